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

The tables list every feature that the requirements ask for, with the tests
that exercise it. A test without a bench name is a `tb_top` test. The set in
parentheses is the selection that runs it: ci is `make test` (the `tb_top`
set `+test=ci` and every case of the model self-test and the unit benches),
all is `make test-full` (`+test=all`, which contains the CI set) and long is
`make test-long` (`+test=long`). Every `tb_top` test checks each packet
against the model, the packet order and the syndrome of every good sector, so
these checks are not repeated in each row. A test named here is not a claim
that it passed on this revision. Its result is under Measured results and
Known issues.

### Ports

| Feature | Tests |
| --- | --- |
| ADC sample bus, four 6-bit samples per cycle | every read test; `tb_timing` every case (ci) |
| Read gate from the formatter | every read test; `gate_drop` (all) drops it mid-codeword; `reset_traffic` (ci) raises it in the first cycle after reset |
| Write gate from the formatter | every write test; `write_gate_pull` (all), `write_fault_drop`, `write_early_while_encoding` (ci), `write_fault_early` (all), `write_reset_gate` (all); `read_zone_wgate_edge` (ci) raises it just after a read gate |
| Read data on `m_axis` (64 bits) with per-sector status in TUSER, under backpressure | every read test; `noisy_512` (ci, TREADY high on 80% of cycles), `reset_traffic` (ci, 70%), `overrun` (ci, TREADY low for 30,000 cycles), `flush_beat_200` (ci) |
| Write data on `s_axis` (64 bits) | every write test, with random TVALID gaps; `write_wrong_length` (all), `write_flush_mid_packet` (all), `write_back_to_back` (long, 20% to 30% gaps) |
| Write-PHY port pulling four NRZ bits and their precompensation codes | every write test, pulls at the bit rate; `write_full_rate` (long, a pull every cycle), `write_gate_pull` (all); `write_short_packet_prefill` (ci, `wphy_valid` within its bound after short block-coded packets) |
| APB4 registers, PSLVERR and PREADY | `apb_reset`, `apb_shadow_commit`, `apb_errors`, `apb_bank_in_use`, `apb_reset_edges`, `apb_irq_reset` (ci) |
| Interrupt | `apb_errors` (ci, TBLERR), `apb_irq_reset` (ci, TBLERR and FLUSH across resets), `overrun` (ci), `flush_beat_200` (ci), `flush_release_fail` (ci), `flush_fail` (all), FAIL after a flush, `hold_release` (ci), `sync_marks` (all, NOSYNC), `retry_hold` (all, HOLD) |

### Units

| Feature | Tests |
| --- | --- |
| DC correction (mean loop) and baseline correction (decision-directed loop) | `tb_timing` `bitexact_adapt` (ci, BLC_SHIFT 5 beside DC_SHIFT 8, bit-exact at every stage); `dc_offset_tanh` (all, zone with the baseline loop on, 10% DC) |
| MR-asymmetry correction | `tb_timing` `bitexact_mra` (ci, MRA 31, -32, 13 and -7 on the asymmetry each cancels, bit-exact at every stage); `mra_tanh` (ci, asymmetry 0.12 on the tanh zone file, MRA 23) |
| Thermal-asperity detection with LLR erasure | `thermal_asperity` (all), `recovery_traffic` (all), `metrics_frontend` (ci), hard sectors of `long_use_case_1` and `long_use_case_1_full` (long); `asperity_erased_codeword` (ci), codewords erased but for their first bits leave not converged; `asperity_uncovered_column` (ci), codewords erased inside a column that no check row reads leave not converged; `tb_ldpc` `erasure` (ci), erased sectors that must not converge and erased bursts that decode; `tb_ldpc` `uncovered_column`, `uncovered_nb` (ci), zero LLRs in columns outside every check row |
| 64-phase polyphase interpolator, 0 to 4 samples per cycle | `tb_timing` `bitexact`, `bitexact_run`, `instants` (ci); `clean_1g5_512`, `clean_0g9_512` (all) |
| Decision-directed timing detector and second-order loop with zero-phase start | `tb_timing` `lock_noiseless`, `lock_noisy`, `freq_acq_worst_phase`, `bitexact_gear`, `zps_gate_fall` (ci) |
| AGC | `tb_timing` bit-exact cases (ci), which compare `agc_gain` and the gain stage output with the model in every cycle; `tb_timing` `pad_run` (ci) |
| 10-tap four-parallel equalizer, LMS-adapted | `tb_timing` `lms_drift`, `bitexact_adapt`, `slip_tanh_24db` (ci); zone-file tests with EQ_MU 3, such as `noiseless_zones_512` (ci) and `next_sector_4k` (all) |
| Programmable five-tap target: PR(12321), EEPR4 or loaded | PR(12321) in most tests; EEPR4 in `tb_timing` `bitexact_eepr4` (ci), `noiseless_zones_512` (ci), `long_clean_eepr4` (long), `write_eepr4_0g9` (all); the loaded target 4, 14, 22, 20, 10 in `tb_timing` `bitexact_loaded` and `loaded_target` (ci) |
| Preamble qualification | `tb_timing` `preamble_pr12321` (ci); every read test |
| Error-tolerant sync-mark correlator with a backup mark | `sync_marks` (all), `metrics_frontend` (ci), `recovery_traffic` (all), `tb_timing` `sync_err_all_mismatch` (ci); `misframe_late_mark` (ci) and `misframe_random_marks` (all), a primary hit one or two bits off rejected by the backup mark; `misframe_backup_late` and `misframe_primary_late3` (ci), a codeword framed one bit late by the backup mark or three bits late by the primary mark, which the parity pattern keeps from converging |
| Sector and parity layout counters | parity periods (PPER) from 1 to 11 in `write_encode_512` (all), `write_readback_4k` (long), `mtr_noisy` (all), `long_mtr_noisy` (long), `noiseless_parity_split` (all) |
| Eight radix-2 16-state max-log SOVA engines on overlapping 512-bit windows | `tb_sova` every case (ci), including `pass_4k` and the concurrent slots; first-pass LLRs of every decoded `tb_top` sector |
| Eight data-dependent noise-predictive filter sets | `tb_sova` `noisy_pmem24`, `noisy_pmem64`, `noisy_pmem16`, `mtr_low_snr` (ci); the zone-file tests, which load non-zero predictors (`noiseless_zones_512` (ci), `dc_offset_tanh` (all)) |
| Path memory programmable from 16 to 64 | `tb_sova` `noisy_pmem16`, `noisy_pmem24`, `noisy_pmem40_arriving`, `noisy_pmem64` (ci); 32 in `tb_top` zones and 48 in the retry sets of `retry_hold` and `hold_retry` (all) |
| Branch-enable table indexed by codeword position, suspended over parity | `tb_sova` `mtr_parity_split`, `mtr_low_snr`, `seam_later_mtr` (ci); `mtr_clean`, `mtr_noisy`, `mtr_checker_catch`, `noiseless_parity_split` (all); `long_mtr_noisy`, `long_mtr_seams` (long) |
| Sector buffer for four sectors in SRAM macros | every read test; `make ram-macros` checks every wrapper shape (outside CI); the write and read order in the bound checkers of every `tb_top` test, the decoder's share of it in every `tb_ldpc` case, `tb_sova` `slow_writes`, `slow_writes_after_cancel`, `slow_writes_order` (ci) and `make formal` work and store tasks (ci) |
| Global and local iteration policy | `noisy_512` (ci), `iteration_budgets` (all), `never_converge` (all), `tb_ldpc` `zero_budget` (ci) |
| Deadline cut under buffer pressure | `cut_pressure` (ci), `hold_cut` (all), `long_mtr_noisy` (long) |
| In-order release and overrun runs | `overrun`, `overrun_no_slot`, `no_slot_reports`, `report_edge` (ci); `overrun_sizes`, `retry_stream`, `release_report` (all); `make formal` order task (ci) |
| Flush | `flush_beat_200`, `flush_overrun_run`, `flush_no_slot`, `flush_waiting`, `flush_release_fail`, `write_flush_while_encoding` (ci); `flush_fail`, `flush_decode_phases`, `retry_pslverr`, `write_flush_mid_packet` (all) |
| Layered normalized min-sum LDPC decoder, 384 lanes | `tb_ldpc` `noiseless`, `noisy_converge`, `no_converge`, `back_to_back` (ci); every decoded `tb_top` sector |
| Base matrix of up to 8 by 96 circulants loaded at run time | `tb_ldpc` `bank_load`, `layouts`, `list_short`, `list_column`, `list_layers`, `uncovered_column`, `uncovered_nb` (ci); `zone_change`, `edge_list_short`, `edge_list_nb` (all); load errors in `apb_errors` (ci) |
| Early stop on zero syndrome | `tb_ldpc` `noisy_converge`, `zero_write` (ci); the clean `tb_top` sectors, which leave after one or two of their five local iterations (`clean_2g2_512` (ci)) |
| Interlocks for layer pipeline hazards | `tb_ldpc` `bad_order`, `slow_buffer` (ci); `metrics_stalls` (all) against the bench's own stall count |
| Scrambler | `format_scrambler_off` (ci), `format_scrambler_off_noisy`, `format_scrambler_switch` (all); every write test |
| Table-driven block modulation encoder | `write_early_while_encoding`, `write_flush_while_encoding`, `write_short_packet_prefill` (ci, BC_M = BC_N from 1 to 8); `write_mtr` (all) |
| Block decoder | `mtr_clean`, `mtr_invalid`, `noiseless_mtr`, `noiseless_parity_split` (all) |
| QC-LDPC encoder from the dual-diagonal parity part | every write test, with the bench's own syndrome of the written codeword after it removes the parity pattern, and a nonzero syndrome before; `write_encode_time` (ci); `write_edge_list_short` (all) |
| Precoder | `write_readback_512`, `write_mtr` (all); `mtr_clean`, `noiseless_mtr` (all) on the read side |
| Pattern-dependent write precompensation | every write test compares the codes with the model, on a table that holds every code; `write_encode_512` (all) |
| Rate FIFO to the PHY | `write_encode_time`, `write_fault_drop` (ci); `write_gate_pull` (all); `write_full_rate` (long) |
| Registers and table banks | `apb_reset`, `apb_errors`, `apb_bank_in_use` (ci); `mtr_invalid`, `open_after_gate_commit` (all) |
| Zone shadowing | `apb_shadow_commit`, `read_zone_wgate_edge` (ci); `zone_change`, `zone_commit_wgate`, `format_scrambler_switch`, `write_zone_change` (all) |
| Stored-sample reprocessing for firmware retries | `hold_release` (ci, hold and release); `retry_hold`, `hold_retry`, `retry_repeat`, `retry_stream`, `retry_zone_change`, `retry_pslverr` (all) |
| Channel-quality metrics | `metrics_frontend` (ci); `metrics_events`, `metrics_lowrel_globals`, `metrics_snapshot_edge`, `metrics_stalls` (all) |

### Use cases

| Use case | Tests |
| --- | --- |
| 1. Outer-zone track read, back-to-back 4 KiB sectors at 2.2 Gb/s with a four-iteration sector every eighth | `long_use_case_1`, `long_use_case_1_full`, `long_use_case_1_op` (long) |
| 2. The whole zone table, bit-exact, with zone changes through shadow registers | `clean_2g2_512`, `clean_2g2_4k`, `noiseless_zones_512` (ci); `clean_1g5_512`, `clean_0g9_512`, `zone_change`, `noiseless_zones_512_swap`, `noiseless_zones_4k` (all); `long_clean_0g9_4k`, `long_clean_1g5_4k`, `long_clean_eepr4` (long) |
| 2. Sync mark at the first opportunity, 1,000 trials, misses printed | `tb_timing` `sync_2g2`, `sync_1g5`, `sync_0g9` and their `_20db` and `sync_tanh_*_20db` forms (ci); `sync_statistic` (ci, 40 noiseless trials); `long_sync_statistic`, `long_sync_0g9`, `long_sync_1g5`, `long_sync_2g2`, `long_sync_tanh_*`, `long_sync_lorentz_*_20db`, `long_sync_op_*` (long) |
| 3. MTR format with the j=2/j=3 branch table and an enumerated codebook | `mtr_clean`, `mtr_noisy`, `mtr_noisy_25db`, `mtr_checker_catch`, `mtr_invalid`, `noiseless_mtr`, `write_mtr` (all); `long_mtr_noisy`, `long_mtr_noisy_25db_seeds`, `long_mtr_seams` (long). Path memory 24 against 64 in `make model-selftest` (ci) and `make path-memory` |
| 4. Accuracy of the bit-true chain against the floating-point model | `make accuracy`, in the model only |
| 5. Recovery | the rows of Recovery and reset below |
| 6. Write and read back | every write test. `write_encode_time`, `write_fault_drop` (ci); `write_encode_512`, `write_readback_512`, `write_eepr4_0g9`, `write_mtr`, `write_then_read` (all); `write_readback_4k`, `write_back_to_back` (long) |

### Invariants and corner cases

| Feature | Tests |
| --- | --- |
| Noiseless input decodes exactly | `noiseless_zones_512` (ci); `noiseless_zones_512_swap`, `noiseless_zones_4k`, `noiseless_mtr`, `noiseless_parity_split` (all); `tb_sova` `noiseless`, `tb_ldpc` `noiseless` (ci) |
| The buffer neither loses, duplicates nor reorders sectors | `make formal` order, size, slot and store tasks (ci); the scoreboard of every `tb_top` test |
| A sector reported good has zero syndrome | the bench's own syndrome of every good packet in every `tb_top` test; `good_syndrome_count` (ci) shows that the check runs |
| Sync mark on the last window position | `mark_last_window` (all) |
| Parity straddling a codeword boundary in the branch table | `noiseless_parity_split` (all); `tb_sova` `mtr_parity_split` (ci). At the top level the MTR format places parity between codewords, as in `long_mtr_noisy` (long) |
| The interpolator skipping a sample at a window edge | cover point `interp_skip_window_edge`, hit in `clean_0g9_512` and `clean_1g5_512` (all); `tb_timing` `instants` (ci) |
| Iteration budget exhausted while the buffer is full | cover point `budget_buffer_full`, hit in `hold_cut` and `metrics_events` (all) |
| A zone change with a retry pending | `retry_zone_change`, `hold_retry` (all) |

### Recovery and reset

| Feature | Tests |
| --- | --- |
| Thermal asperity mid-sector | `thermal_asperity`, `recovery_traffic` (all); `metrics_frontend`, `asperity_erased_codeword`, `asperity_uncovered_column`, `tb_ldpc` `erasure`, `uncovered_column` (ci) |
| Missed primary sync mark | `sync_marks`, `recovery_traffic` (all); `metrics_frontend`, `misframe_late_mark`, `misframe_backup_late` (ci) |
| A sector that never converges | `never_converge`, `recovery_traffic`, `iteration_budgets` (all); `hold_release` (ci) |
| Read gate dropped mid-sector | `gate_drop`, `recovery_traffic` (all) |
| Reset under traffic | `reset_traffic`, `reset_one_cycle` (ci); `write_reset_traffic`, `write_reset_gate` (all); `tb_timing` `reset_mid_sector`, `tb_ldpc` `abort` (ci) |
| Firmware retry reprocessing stored samples with new settings | `retry_hold`, `hold_retry`, `retry_repeat`, `retry_stream`, `retry_zone_change` (all) |
| Later sectors unharmed after each case | the sectors that follow the damaged one in each test above; `next_sector_4k` (all); `long_use_case_1_op` (long) |
| No transfer accepted while in reset | `apb_reset_edges` (ci, APB); `write_reset_traffic` (all, TREADY and `wphy_valid` low in reset) |
| An access in the first cycle after reset | `apb_reset_edges`, `apb_irq_reset`, `reset_traffic`, `reset_one_cycle` (ci); `write_reset_traffic`, `write_reset_gate`, `retry_pslverr` (all) |
| `irq` low from a reset until IRQ_ENABLE is written, also after a reset taken with `irq` high | `apb_irq_reset` (ci); the bench's interrupt rule in every `tb_top` test |

The core has one clock and one reset (`rst_n`), so the reset of the whole
block is the only reset to test alone.

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Ports, sector format, code conventions, TUSER, zone and table rules, write path, error cases |
| `doc/registers.rst` | Register map and command rules (included in the interface specification) |
| `doc/architecture.rst` | Microarchitecture, unit interfaces and budgets |
| `doc/scheduler.rst` | Buffer, iteration scheduling, cut, retry hold, flush |
| `doc/datapath/*.rst` | Bit-true definitions of timing and gain, equalizer and framing, detector, LDPC decoder |
| `doc/design_review.rst` | Review findings and the test that covers each |
| `doc/verification.rst` | Reference model, channel model, test inputs, checkers, coverage and measured results |
| `doc/test_plan.rst` | Top-level tests |
| `doc/formal.rst` | Scheduler and job picker proofs |
| `doc/implementation.rst` | Unit synthesis and slow-corner timing, layout and gate-level simulation |
| `sw/wp_regs.h` | Firmware register header |

## Build and test

The build needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices and bitwuzla,
a C compiler, GNU make, Python 3 and, optionally, ccache. The test command is

```
make lint elab formal test coverage-ci mutants-ci
```

which `.ci/run` calls on a clean clone, with lint, elaboration and the proofs
running beside the tests, the coverage check and the mutant runs. `make
coverage-ci` builds its own line-coverage `tb_top` in `build/cov-ci`, with
only the design's lines (`rtl/`) instrumented, so the plain benches that `make
test` leaves in `build` are still the unmutated benches of `make mutants-ci`. The other
targets are listed below.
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
| `make coverage-ci` | Line coverage of `tb_top` over the CI set with `write_mtr` and `write_wrong_length` added (`+test=ci,write_mtr,write_wrong_length`), in its own build (`build/cov-ci`), one test per process, failing when a unit is below 90% of its lines with the exclusion list applied |
| `make mutants-ci` | Every row of the mutant table (deliberate test bugs), each on a copy of the tree and run against the bench and test its row names |
| `make mutant-proofs` | The eqy equivalence proofs of the mutant rows listed in `dv/mutants/proofs.txt`, with their controls, alone (`make mutants-ci` runs them too) |
| `make ram-macros` | Bounded check of every RAM wrapper shape (single port and one read one write), macro-mapped and behavioural, against a reference memory |
| `make path-memory` | The long path-memory comparison of the model (4,000 MTR sectors, about 15 minutes) |
| `make test-full` | Every bench, with `tb_top` running all directed tests (`+test=all`) |
| `make test-long` | The long top-level runs (`+test=long`) |
| `make mutants` | Every row of the mutant table |
| `make coverage` | Line, toggle and functional coverage of `tb_top` over `+test=all` in its own build (`build/cov`), one test per process, with the report in `build/cov/coverage_report.txt` |
| `make coverage-report` | The report of `make coverage` again from the merged data in `build/cov`, with no build and no test run |
| `make bench-tb_ldpc` (or another bench) | Build and run one bench, with `PLUSARGS` passed to it |
| `make model-selftest` | The reference model's own checks |
| `make accuracy` | Loss sweep of the bit-true chain against the floating-point chain, front end included, on one worker process per core. Set the worker count with `ACCURACY_ARGS="--workers N"` on a shared machine, and the CPU budget per zone with `--budget SECONDS` (4,000 by default; 2,000 took about 100 minutes on three workers of a shared machine). Beside the rates of every point it prints the cause of each failed sector in each chain (no mark, wrong mark, timing slip, equalizer, gain or DC excursion, noise). `--points 26,27,28 --sectors N` runs the listed SNRs alone with N sectors each, `--subst all` adds one chain per front-end stage in floating-point form (stages joined by `+`, or `float` for all), and `--zone NAME --points SNR --dump SEED` prints one sector's trace in every chain (see Fixed-point loss in the verification chapter) |
| `make acs-slice` | Synthesis and timing of one 16-state ACS slice |
| `make synth` | Unit synthesis and slow-corner timing |
| `make sta-core` | Output arrival of every unit netlist against the port budget that its neighbour assumes (500 ps, or the budget split of the unit constraints), then the unit netlists linked under `wp_top` and timed as one at the slow corner, with the worst path that crosses a unit boundary (after `make synth`) |
| `make pnr` | Unit layout with the OpenROAD flow at both corners, one unit at a time, then the layout report with each unit's clock insertion delay (`PNR_UNITS` picks units or slices, `make pnr-report` prints the report again, `PNR_BUILD` reads another build folder, `make pnr-clock` measures the insertion delay of a run stopped at the clock tree with `PNR_TARGET=cts`) |
| `make gate-sim` | Routed netlists simulated from unknown values in Icarus Verilog against the RTL (`GATE_UNITS` picks units) |
| `make pnr-synth`, `make gate-sim-synth` | The flow's synthesis step alone, and the same gate-level check on its netlists |
| `make gate-top` | The top-level bench with the units of `GATE_TOP_UNITS` replaced by their flow or unit synthesis netlists (`GATE_TOP_STAGE`), read through the Liberty cell functions unless `GATE_TOP_CELLS=udp` (line by line with `GATE_TOP_FLATTEN=stream` for a netlist too large for Yosys), running the tests of `GATE_TOP_TEST` |
| `make formal` | SymbiYosys proofs of the scheduler and of the detector array's job picker, with one closing count and a limit of 1,800 s a task |

Verilator only generates the C++ of a bench, and `dv/bench.mk` compiles the
testbench's own classes at -O0 and the design at -O2, because the top-level
bench's test tasks become one coroutine that GCC takes about half an hour to
optimize. The detector engine is verilated once into a library in
`build/engine` that `tb_sova` and `tb_top` share, because Verilator otherwise
emits the engine's code once per instance.

## Measured results

Every target of the requirements is given below with the figure recorded for
it, the make target that measured it and its status: met, missed, or not
measured on this revision. The revision of each top-level run is given after
the table. The verification chapter (Measured results) gives the other
figures, such as the decoder and detector cycle counts, the timing bench and
the per-test results behind these rows.

| Target | Recorded figure | Make target | Status |
| --- | --- | --- | --- |
| Use case 1: data, status and sampled internal LLRs match the model bit for bit | 16 of 16 sectors bit-exact in data, status and first-pass LLRs, in order, at full load (`long_use_case_1_full`, 725 checks) and in `long_use_case_1` (710 checks). `long_use_case_1_op` decodes 23 of 24 sectors at 25 dB, and the failed one leaves once, in order and bit-exact with the model. All three passed again after the accumulator load and the integral step of the timing loop changed (revision 88f3e0e, with the plans of the new searches given as plusargs, which revisions 875dbc4 and d55f231 then made the tests' own). `long_use_case_1` and `long_use_case_1_full` pass on revision c3ef0e4 (710 and 725 checks) with hard-sector seeds and flips from new searches, because the plans had moved (on revision 1e44037 the model already decoded a hard sector in one global iteration and failed the other), and `long_use_case_1_op` passes on revision d8ff83f (876 checks), whose design and model decode every code that names all of its columns as this revision's do | `make test-long` | met |
| Use case 1: the rate is sustained with one global plus up to five local iterations per sector | every normal sector in one global iteration with all five local iterations, gates every 10,176 cycles (2.2 Gb/s back to back), no overrun, no cut (`long_use_case_1_full`) | `make test-long` | met |
| Use case 1: a sector needing four global iterations every eighth sector is absorbed without stalling | hard sectors 3 and 11 in four global iterations, no stall, no cut, detector utilization 57.6% and decoder 22.5% over 176,108 cycles (`long_use_case_1_full`, revision c3ef0e4). Both hard sectors start their release 4.53 and end it 4.58 sector times after their gates, against the third follower's lead point at 3.95 and the architecture's estimate of about 3.8 (DR-9) | `make test-long` | met (the finish misses the estimate, see Known issues) |
| Use case 2: bit-exact against the model over the zone table | every zone file (both sector sizes, both channels, three rates) with the scrambler on and off, data back exactly and equal to the model (`noiseless_zones_512`, `noiseless_zones_512_swap`, `noiseless_zones_4k`), on revision b55e082 (`make test-full`) and in the coverage run of revision eb9fa32 | `make test-full`, `make coverage` | met |
| Use case 2: zone changes between sectors through the shadow registers | `zone_change`, `format_scrambler_switch`, `write_zone_change`, `retry_zone_change` and `apb_shadow_commit` pass on revision b55e082 (`make test-full`), with `read_zone_wgate_edge` and `zone_commit_wgate` for a `wgate` edge just after a read gate, and in the coverage run of revision eb9fa32 | `make test-full`, `make coverage` | met |
| Use case 2: sync mark at the first opportunity in at least 99% of 1,000 trials, random phase, ±0.3%, 128-bit preamble, misses printed | top level on revision 828e786, with the parity pattern and the framer's check of the backup mark, all 19 sync runs of `make test-long`: 1,000 of 1,000 in 16 of them, namely the tanh zone files at 28 dB (`long_sync_tanh_*`) and at their operating points (28 dB with other seeds, `long_sync_op_tanh_*`), the Lorentzian zone files at 20 dB and at their operating points (28, 22 and 24 dB), the Lorentzian channel with EEPR4 at 26 dB at each rate (`long_sync_0g9`, `long_sync_1g5`, `long_sync_2g2`) and the noiseless channel (`long_sync_statistic`); the tanh zone files at 20 dB find 994, 999 and 996 at 0.9, 1.5 and 2.2 Gb/s (`long_sync_tanh_*_20db`). On revision 3b1bd70, whose design and model decode every code that names all of its columns as this revision's do, the 19 runs pass again, with 1,000 of 1,000 in the same 16 and 994, 1,000 and 994 at 0.9, 1.5 and 2.2 Gb/s on the tanh zone files at 20 dB. Why two of those counts moved by a few trials was not examined. `tb_timing` (also in `make test`) on the same revision, Lorentzian with EEPR4: 1,000 of 1,000 at every rate at 26 dB, and 1,000, 999 and 1,000 at 2.2, 1.5 and 0.9 Gb/s at 20 dB, and tanh at 20 dB 994, 997 and 999. Every sync test prints its misses | `make test-long`, `make test-full` | met |
| Use case 2: the same statistic in the model's zone check, which starts every trial from a reset front end (300 trials at the zone files' reference noise of 20 dB) | mark in 97.7%, 99.0% and 99.0% (tanh) and 99.7%, 100% and 100% (Lorentzian) at 0.9, 1.5 and 2.2 Gb/s, on revision 4a217c5, with the parity pattern and the framing check of the backup mark (98.0%, 99.7% and 100% on tanh on revision c8a4433, before the check) | measured with `build/zones/gen_zones --check --trials 300 tests/cases/zones/*.zone` | missed on the tanh zone at 0.9 Gb/s |
| Use case 3: the detector never emits a sequence that the branch table forbids | no violation in 322,560 decisions of `long_mtr_seams` (42 passes, 18 of them later passes) and 737,280 of `long_eepr4_seams`, nor in the first passes of every MTR test (`long_mtr_noisy`: 130,656 constrained steps and 183,568 decided LLRs). `mtr_checker_catch` shows that the checker fails on a narrower table. The long runs are of revision 430afb9, and the MTR tests of `+test=all` passed on revision b55e082 | `make test-full`, `make test-long` | met |
| Use case 3: path memory 24 costs at most 5% in bit error rate against 64 | 3.85% over 4,000 MTR sectors (95% interval 3.21% to 4.49%, one-sided upper bound 4.39%) on revision e9982b9, before the model's end mask and carried windows, not re-measured since. 4.1% over the 300 sectors of the self-test on revision b55e082 | `make path-memory`, `make model-selftest` | met |
| Use case 4: within 0.3 dB of the floating-point model at detector BER 1e-3 | tanh 2.2 Gb/s, 512 bytes: 0.25 dB (95% interval 0.06 to 0.47), 26.90 against 26.64 dB on 10,000 sectors at each of 26 to 29 dB. Lorentzian EEPR4 2.2 Gb/s, 512 bytes: the bit-true chain crosses 0.54 dB before the floating-point chain (-1.21 to -0.16), because the floating-point front end still slips more often on that zone. Tanh 2.2 Gb/s, 4 KiB: 0.17 dB (0.03 to 0.74, open), 63% of the planned sectors. All on revision 42fce73, before the framing check of the backup mark in both model front ends (verification chapter, Measured loss) | `make accuracy ACCURACY_ARGS="--workers 5 --zone tanh_2g2_512 --points 26,27,28,29 --sectors 10000 --seed-base 11000000"`, `make accuracy ACCURACY_ARGS="--workers 5 --zone lorentz_2g2_512 --points 21,22,23,24,25,26,27 --sectors 5000 --seed-base 9000000"`, `make accuracy ACCURACY_ARGS="--workers 5 --budget 15000 --zone tanh_2g2_4k"` | met on the estimate on the tanh zones (tanh 4 KiB 0.17 dB with its interval open above), the tanh 512-byte interval reaching 0.47 dB; the Lorentzian gap is negative beyond 0.3 dB, so the sweep's own check fails (Known issues) |
| Use case 4: within 0.3 dB at LDPC sector failure rate 1e-2 | tanh 2.2 Gb/s, 512 bytes: 0.13 dB (95% interval -0.02 to 0.29), 25.53 against 25.40 dB on 6,377 sectors at each of 24 to 27 dB, against 0.59 dB (0.36 to 0.79) with the equalizer accumulators loaded on a step as before. Lorentzian EEPR4 2.2 Gb/s, 512 bytes: -0.58 dB (-0.89 to -0.24), the bit-true chain ahead. Tanh 2.2 Gb/s, 4 KiB: 0.30 dB (0.08 dB to open), 3,075 sectors at each of 25 to 28 dB (63% of the plan), where the bit-true front end loses the mark in 18 sectors and the floating-point chain in none. All on revision 42fce73 | `make accuracy ACCURACY_ARGS="--workers 5 --budget 12000 --zone tanh_2g2_512 --subst tapstep"`, and the Lorentzian and 4 KiB runs of the row above | met on tanh 512 bytes with its interval inside 0.3 dB; met on the estimate on tanh 4 KiB (0.30 dB, interval open above); the Lorentzian gap is negative beyond 0.3 dB (Known issues) |
| Use case 5: every sector leaves exactly once, in order, with zero syndrome or flagged failed, and later sectors are unharmed | checked in every `tb_top` test. `thermal_asperity`, `sync_marks`, `never_converge`, `gate_drop`, `reset_traffic`, `recovery_traffic`, `next_sector_4k`, the retry tests, `misframe_late_mark`, `misframe_random_marks`, `flush_release_fail`, `flush_decode_phases` and `reset_one_cycle` pass on revision b55e082. `asperity_erased_codeword` passes on revision c3ef0e4, where all eight codewords erased but for their first 6 or 10 bits leave not converged with TA set, while on revision 1e44037, before a zero APP value stopped satisfying a check row, all eight left good with the data of the all-zero codeword (2,586 to 2,676 of 5,376 codeword bits wrong). `asperity_uncovered_column` passes on revision 7070066, where all twelve sectors with 258 to 356 bits erased inside column 0, which its edge list leaves in no check row, leave not converged with TA set, G 3, L 1 and UNSAT 1, and the normal sector after each three leaves good with its data, while with the RTL and model of revision e824bb6 all twelve left good with 129 to 182 codeword bits wrong and `a_converged_nonzero` fired on each, and `long_use_case_1_op` leaves its not-converged sector once, in order and flagged, with the others bit-exact, on revision 88f3e0e (a truncated and a not-converged sector on revision 430afb9) | `make test-full`, `make test-long` | met |
| Use case 6: encoder output matches the model, every written codeword has zero syndrome, written data reads back | every write test passes (the 18 of `+test=all` on revision b55e082, with the drains during block encoding and the short block-coded packets and the long `write_readback_4k`, `write_back_to_back` and `write_full_rate` on revision 430afb9), each comparing the encoder output with the model and checking the written codeword's syndrome, and the read-back tests returning the data | `make test-full`, `make test-long` | met |
| Noiseless input decodes exactly | every zone file of the zone table with the scrambler on and off, the MTR format and the rate-8/10 format whose codewords parity splits, each data back exactly and equal to the model: `noiseless_zones_512`, `noiseless_zones_512_swap`, `noiseless_zones_4k`, `noiseless_mtr`, `noiseless_parity_split` pass in `make test-full` on revision b55e082. `long_clean_eepr4` fails on revision 42fce73, the last run of `make test-long`: its first noiseless sector on the bench's own EEPR4 settings at 1.5 Gb/s is not converged since the integral step of the timing loop rounds (Known issues) | `make test-full`, `make test-long` | missed in `long_clean_eepr4` |
| The buffer neither loses, duplicates nor reorders sectors (proved formally) | order, size, held, work, slot and store proved for every depth (slot and store without any rule on read-gate edges), fullgate to depth 24, all eleven scheduler covers reached (nine in the `.ci/run` figure below, before the two store-order covers), the detector picker proved for every spread with four covers reached. 11 of 11 tasks pass, with the bounded progress run below, 1,147 s in `.ci/run` on two cores | `make formal` | met |
| A sector reported good has zero syndrome | checked by the bench's own syndrome on every good packet of all 81 tests of the coverage run of revision eb9fa32 and of the long runs of revision 430afb9, with no violation. `good_syndrome_count` shows that the check runs | `make coverage`, `make test-long` | met |
| Corner case: sync mark on the last window position | `mark_last_window` passes on revision b55e082, and the cover bin `sync_last_window` is hit in the coverage run of revision eb9fa32 | `make test-full`, `make coverage` | met |
| Corner case: parity straddling a codeword boundary in the branch table | `noiseless_parity_split` passes on revision b55e082, and the cover bin `parity_splits_codeword` is hit in the coverage run of revision eb9fa32. `tb_sova` `mtr_parity_split` passes in the same `make test-full` | `make test-full`, `make coverage` | met |
| Corner case: the interpolator skipping a sample at a window edge | the cover bin `interp_skip_window_edge` is hit in the coverage run of revision eb9fa32 (by `clean_0g9_512` and `clean_1g5_512` in the test plan), and `tb_timing` `instants` passes in `make test-full` on revision b55e082 | `make coverage`, `make test-full` | met |
| Corner case: iteration budget exhausted while the buffer is full | the cover bin `budget_buffer_full` is hit in the coverage run of revision eb9fa32 (by `hold_cut` and `metrics_events` in the test plan), and both tests pass on revision b55e082 | `make coverage`, `make test-full` | met |
| Corner case: a zone change with a retry pending | `retry_zone_change` and `hold_retry` pass on revision b55e082, and the cover bin `retry_zone_change` is hit in the coverage run of revision eb9fa32 | `make test-full`, `make coverage` | met |
| One 600 MHz clock (1,667 ps) at the slow corner | all 17 units meet it on revision bc2b037, with the budget splits between units in their constraints, and the five units that this revision changed meet it again on this revision's RTL: `wp_ctrl` +30.0 ps, `wp_sched` +38.0 ps (both against their splits), `wp_wenc` +677.5 ps, `wp_frame` +199.9 ps and `wp_sbuf` +182.7 ps. `wp_ldpc_dec` meets it with +303.6 ps (497,260 cells) on revision 0bc2777, whose RTL is this revision's. Where a unit has a split, its worst slack is the margin of a port against the split, from +21.1 ps (`wp_ldpc_enc` `enc_busy`) to +44.4 ps (`wp_metrics`) in eight units, +151.8 ps in `wp_sbuf` and +754.9 ps in `wp_wenc`. The other units have +112.1 ps (`wp_cond`) to +451.9 ps (`wp_ldpc_dec`), with `wp_frame` at +153.8 ps. ACS slice 1,206 ps (slack +434 ps) with the loop closed through the path memory | `make synth`, `TOP=wp_acs_loop make acs-slice` | met |
| The full-size design is synthesized and timed | every unit synthesized on revision bc2b037 (3,005,721 cells with the eight engines counted, 16 minutes of wall time in three parallel runs at a load of 9 to 15), and the unit netlists of that revision linked under `wp_top` (3,005,752 instances, macros as Liberty models) and timed as one at the slow corner with one ideal 1,667 ps clock and 500 ps core port budgets: worst slack +269.5 ps (register to register inside `wp_timing_loop`), TNS 0.0 ps, 12,829 MB peak, 11.0 minutes for both steps. The flattened top level is not synthesized, because it needs more than 13 GB. The linked core was not timed again with the netlists of the units changed since | `make synth`, `make sta-core` | met for the linked unit netlists of revision bc2b037 |
| Paths between units fit the 500 ps port budget that each unit's constraints assume | every unit output meets the budget that its receiver assumes, 500 ps or one of 16 budget splits stated with their reasons in the unit constraints (implementation chapter, Paths between units), with the smallest margin +21.1 ps (`wp_ldpc_enc` `enc_busy` against 250 ps). Every one of the 120 input-to-output paths fits its budget, and the ten units with a split meet the clock with it. The whole linked core with the crossing report (every netlist of revision bc2b037, all eight engines) has a worst slack of +269.5 ps inside `wp_timing_loop`, and its worst path across a unit boundary is +382.4 ps, `wp_ldpc_dec` `dext_block[0]` into `wp_sbuf` | `make sta-core`, `make synth` | met |
| Failing paths are fixed in the RTL, not by relaxing the clock, and every timing exception has a reason | every unit is timed at 1,667 ps. `wp_sbuf`, `wp_ldpc_dec` and `wp_det` failed at earlier revisions and were fixed in the RTL. The synthesis constraints hold one exception, the false path from `rst_n`, because the reset tree is built only at placement, and the layout constraints hold none (implementation chapter). The budget splits between units are port delays, each with its reason in the synthesis constraints. Every laid-out unit meets hold at the fast corner (Layout row) | `make synth`, `make pnr` | met |
| A release has all its features and no known data corruption or hang | the features tables list every feature of the requirements with its tests, and Features not yet complete under Known issues names only sign-off runs (layout and gate level). No data corruption or hang is known within the specification's limits. A sector whose erased bits lie in a column that no check row reads leaves not converged (`asperity_uncovered_column`, `tb_ldpc` `uncovered_column` and `uncovered_nb`). Beyond them a read gate is lost once more than 4 x 65,535 overruns wait at a full order queue, and overrun packet lengths are exact only while fewer than 256 sectors are outstanding. Progress is checked only as a bounded run | none, from the known issues | none known within the specification's limits |
| CI of lint, test, elab, formal and mutants within half an hour | 102.1 minutes (6,124 s) for `CI=true .ci/run` on a clean clone of revision cea2c8c on six cores (`taskset -c 2-7`), beside a two-core run of the same revision and, for its first 50 minutes, the decoder's gate-level build: `make lint` 181 s, `make elab` 581 s, `make test` 1,412 s (451 passed), `make formal` 1,653 s, `make coverage-ci` 1,630 s and `make mutants-ci` 3,082 s (36 killed, M07, M14 and M37 proved). After it only documents changed. The same revision took 168.9 minutes (10,134 s) on two cores (`taskset -c 0,1`), started with the six-core run: `make lint` 328 s, `make elab` 1,350 s, `make formal` 2,065 s, `make test` 2,727 s, `make coverage-ci` 2,271 s and `make mutants-ci` 5,136 s, all passed. Revision 8670e71, one test and two `tb_ldpc` cases fewer, took 74.1 minutes (4,448 s) on six cores and 121.9 minutes (7,312 s) on two cores (`taskset -c 0,1`), the two started together, and revision 29800e3 took 55.2 minutes (3,313 s) on six cores with nothing beside it. On revision c726e3a the run took 57.6 minutes on six cores and 106.8 minutes (6,407 s) on two cores (`taskset -c 0,1`) beside it on the same machine. The earlier two-core figures are 83.4 minutes on revision bc2b037, 72.9 minutes on 2d84c8a and 110.4 minutes on 88783b4 | `.ci/run` | missed: over half an hour, and over the 60 minutes kept as the limit for two cores |
| lint: Verilator `-Wall` and slang on each shipped build, every waiver with a reason | passed in `.ci/run` (96 s beside the other targets, revision b55e082) | `make lint` | met |
| elab: no unintended latch, combinational loop, undriven or multiply driven net | passed in `.ci/run` (235 s beside the other targets, revision b55e082) | `make elab` | met |
| test: self-checking unit and top-level tests with assertions on | 451 passed, 0 failed in `.ci/run` on revision cea2c8c (model self-test 332, `tb_ldpc` 19, `tb_sova` 31, `tb_timing` 27, and the 42 `tb_top` tests of `+test=ci`). The one known failure, `long_clean_eepr4`, is outside `make test` | `make test` | met |
| coverage: 90% of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover points | every one of the 66 units at 90% of lines with the 18 excluded line points of `dv/coverage_exclusions.txt` taken out, each with its reason (`wp_metrics_count` and `wp_ram_sp` at 100%, raw 88.9% and 22.7%). Lines 97.4% (2,837 of 2,913 counted points, raw 96.8% of 2,931), toggles 94.4%, and 66 of 66 counted cover points with `write_underrun` excluded, over the 81 tests of `+test=all` (81 passed, 77.7 minutes) on revision 06a6dc5. `wp_ctrl_zone`, `wp_det`, `wp_det_jobs`, `wp_eq`, `wp_frame`, `wp_frame_deliver`, `wp_frame_score`, `wp_ldpc_dec`, `wp_ldpc_enc`, `wp_ldpc_final`, `wp_ldpc_layout`, `wp_ldpc_popcount`, `wp_ldpc_read`, `wp_ldpc_write`, `wp_sbuf`, `wp_sched`, `wp_sched_report`, `wp_sched_store`, `wp_timing_loop`, `wp_top` and `wp_wenc_intake` changed after that run, and `wp_ldpc_mask` and `wp_ldpc_pattern` are new since, so these figures predate their current RTL. The line coverage of this revision is in the next row | `make coverage` | met |
| Coverage in CI | `make coverage-ci` in `.ci/run` on revision cea2c8c: line coverage of the 42 tests of `+test=ci` with `write_mtr` and `write_wrong_length` (44 passed) brings every unit to 90% of its lines with the exclusion list applied, 97.3% in total (2,950 of 3,032 counted points). The lowest units are `wp_ldpc_enc` (90.8%), `wp_ldpc_rotate_stage` and `wp_sova_walk` (90.9%), `wp_ldpc_dec` is at 94.9% and `wp_ldpc_final` and `wp_ctrl` at 100%. It took 1,630 s beside the other targets on six cores | `make coverage-ci` | met for line coverage |
| formal: ordering, ownership, nothing lost or duplicated, and progress within a bound, each also as concurrent SVA in Verilator | ordering, ownership and the buffer properties proved as in the row above, and their concurrent twins run in every bench that compiles the scheduler or the detector array. The detector picker's twins compare both picks with a reference in the bound checker, as the proof does, in `tb_sova` and `tb_top`, and fire on each of six planted picker faults. Progress (`a_head_progress`) is a bounded run: a non-empty queue never goes 49 cycles without a packet being taken, to a depth of 73 cycles from reset, with every neighbour answering within three cycles, one global iteration, no retry and one flush per packet (478 s alone on a loaded machine; a bound of 48 fails at step 52). It is not proved for every depth, nor for larger budgets or retries | `make formal` | met for ordering and ownership; progress met only as a bounded run at one global iteration |
| mutants: 30 one-line RTL faults, each survivor caught by a new test or proved equivalent by eqy or mcy, at most two waived | 39 rows: the 30 drawn rows that remain, the eight that left the table when their lines were rewritten, back on the lines that now do their job, and M39, a dropped reset of the interrupt line found outside the draw. All 39 pass in `make mutants-ci` of `.ci/run` on revision cea2c8c (3,082 s on six cores beside a two-core run): 36 killed by their tests (M39 by `apb_irq_reset`), M07, M14 and M37 proved equivalent by eqy in the same run with their controls rejected, none waived. Every row's line is still found on this revision, those in the changed `wp_frame`, `wp_frame_deliver` and `wp_sbuf` included. M14's proof leaves the timing loop's new rounding bit unmatched since that revision, because the two-core run of bc2b037 failed it while the bit was matched. The verification chapter (Mutants) gives every row, the lines of the rows that came back, the row found outside the draw, and the rows whose test changed | `make mutants-ci` | met |
| Layout at 600 MHz: every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, with separate minimum and maximum delays on all ports | eleven units meet it, with no DRC violation and no open net: `wp_ldpc_enc` (+53.1 ps, hold +6.1 ps, 23,837 cells, revision 2ca6cf8, with the parity pattern) laid out again on this revision's RTL, `wp_timing_loop` (+235.9 ps, hold +14.7 ps, 6,842 cells, 332f5c7), `wp_ctrl` (+168.4 ps, hold +11.9 ps, c839398), `wp_sched` (+50.8 ps, hold +7.7 ps, c839398) and `wp_wenc` (+219.1 ps, hold +7.5 ps, 23,264 cells, e06503e) on RTL equal to this revision's, `wp_cond`, `wp_wout` and `wp_interp` (+169.3 ps, hold +12.4 ps, 47,576 cells, revision 2ab5c4e) on RTL that has not changed since their layouts, and `wp_agc`, `wp_metrics` and `wp_release` on revision c00ffa0 (RTL unchanged since). Worst setup slack at the slow corner +35.6 ps (`wp_release`) to +235.9 ps (`wp_timing_loop`), worst hold slack at the fast corner +6.1 ps (`wp_ldpc_enc`) to +36.3 ps (`wp_release`). Every unit has one config and the one SDC, whose port delays the interface specification states as the core's port timing, with the latest times counted from the edge at the `clk` port before each unit's own clock tree. That tree's insertion delay at the slow corner is 75 to 426 ps over the laid-out units and slices as estimated at the clock tree stage of a second run (`make pnr-clock`), and 234.6 to 281.7 ps at the flops of the routed `wp_ldpc_enc`, whose clock tree stage figures are 46 to 68 ps higher (implementation chapter, Clock insertion delay). The slices of `wp_sova` (`wp_acs_slice`, the 16-state ACS array: +394.9 ps, hold +1.4 ps, 18,768 cells), `wp_frame` (`wp_frame_score`, one mark correlator, before its score valid was added: +82.2 ps, hold +14.6 ps, 27,669 cells) and `wp_sbuf` (`wp_sbuf_arb_slice`, the bank arbiter between flops: +44.1 ps, hold +16.3 ps) meet it too. The framer's check of the backup mark and the buffer's flush input, both of this revision, lie outside those slices. `wp_det` and the slices of `wp_ldpc_dec` and `wp_eq` were not laid out on this revision | `make pnr`, `make pnr-report` | missed (units and slices not laid out) |
| Gate level: started from X in Icarus, the netlist leaves reset with every control output known | 3,000 random cycles in four phases against the RTL, with every table bank loaded first. The bench draws the inputs in name order, drives the write buffer ports of `wp_wenc` from models of the encoder and output stage, which write an entry before they read it, and passes `m_score` of `wp_frame_score` unknown only while its `m_valid` is low, where the specification leaves it undefined. With this bench every output of the routed `wp_ldpc_enc`, `wp_timing_loop`, `wp_ctrl`, `wp_sched` and `wp_wenc` of this revision's layouts (3 of 2,799 flops of `wp_ldpc_enc` unknown after reset, the read row register of its edge table) and of the routed `wp_interp` (2ab5c4e, same RTL) is known after reset and equals the RTL's, and so is every output of the synthesized netlists of `wp_frame_score` (b3fee53), `wp_cond`, `wp_agc`, `wp_wout`, `wp_metrics` and `wp_release` (bc4c4b4, RTL unchanged since) and of `wp_ldpc_enc` (2ca6cf8). With the earlier bench, which drew the inputs in the netlist's port order, the same holds for the routed netlists of `wp_cond` and `wp_wout` (RTL unchanged since) and of an earlier `wp_ldpc_enc` and of `wp_agc` and `wp_metrics` (c00ffa0, same RTL except that the `fe_cfg` input of `wp_agc` has since grown from 272 to 288 bits, which the unit does not read), the synthesized netlists of `wp_interp` and the `wp_det` array logic, and the routed slices `wp_acs_slice` and `wp_sbuf_arb_slice`. The earlier bench failed the routed `wp_frame_score` (3ac0c0e) on its scores in the first two cycles after reset, unknown in the RTL run as well, and that routed netlist was not kept, so its fix was run on the synthesized netlist only. No reset flop turns unknown later in any unit, so no control decision reads a flop without reset. The synthesized slice `wp_ldpc_read` of revision d8ff83f keeps every control output known after reset and no known output differs from the RTL, but the run fails on its data outputs, which the RTL run leaves unknown in 2,960 of 3,000 cycles, because the random shifts select the rotation steps that the 48-lane slice leaves undefined (implementation chapter) | `make gate-sim`, `make gate-sim-synth` | met for the control outputs of the twelve units and three slices run; the `wp_ldpc_read` run fails on data outputs undefined in the slice, the `wp_eq` slice was not run, and the routed `wp_frame_score` was not run with this bench |
| Gate level: the synthesized netlist passes one top-level test | With the routed netlists of this revision's layouts, `clean_2g2_512`, `noisy_512`, `write_encode_time` and `read_zone_wgate_edge` pass (119, 162, 370 and 852 checks) with `wp_timing_loop`, `wp_ctrl` and `wp_sched` replaced together (16-minute build), and `clean_2g2_512` and `noisy_512` with `wp_timing_loop` alone. With the routed `wp_ldpc_enc` of revision 2ca6cf8 alone, `write_encode_time`, `write_readback_512` and `clean_2g2_512` pass (372, 144 and 71 checks, 13-minute build) on the RTL of that revision and the bench with the parity pattern in its syndrome check. With the routed `wp_wenc` alone, `write_encode_time`, `write_early_while_encoding`, `write_short_packet_prefill` and `clean_2g2_512` pass (370, 1,106, 631 and 71 checks, fewer than alone where an earlier test of the run loaded the same tables, 10-minute build). Earlier, `clean_2g2_512`, `write_encode_time` and `noisy_512` passed (119, 370 and 212 checks) with `wp_sched`, `wp_release`, `wp_metrics`, `wp_agc`, `wp_cond`, `wp_timing_loop`, `wp_ctrl`, `wp_wout`, `wp_wenc`, `wp_ldpc_enc` and `wp_interp` replaced by their synthesized netlists of revision a879ccb, before this revision's changes to `wp_ctrl`, `wp_sched` and `wp_wenc` (60-minute build, 2,739 s run). `clean_2g2_512` also passes with the routed `wp_cond` and the earlier routed `wp_timing_loop`. The other units stay RTL, and the checkers that read internal nets of a replaced unit are left out. With the netlists of `make synth` (`GATE_TOP_STAGE=unit`), flattened by Yosys to gates and flops from their Liberty cell functions, `clean_2g2_512` and `noisy_512` pass (119 and 162 checks) on the bench and RTL of revision 409f109 with, one per build, `wp_frame` (409f109 netlist, 14-minute build, 4.0 GB peak), `wp_eq` (2ab5c4e netlist, same RTL, 19-minute build after a stopped first build) and the `wp_det` array logic with RTL engines (409f109 netlist, 9-minute build). `wp_det` with its eight `wp_sova` netlist engines passes both tests (119 and 162 checks) on the bench and RTL of revision 4ca5dbf with netlists of that revision (30-minute build, 4.2 GB peak, 59 s run), with the branch-table checker and the engine assertions left out, because they read engine internals. Both tests pass as well with `wp_sbuf` on the bench, RTL and `make synth` netlist of revision 4ca5dbf (29-minute build, 4.3 GB peak). `wp_ldpc_dec` (0bc2777 netlist with the count of columns outside every check row, 497,260 cells) passes both tests, `asperity_erased_codeword` and `asperity_uncovered_column` (119, 162, 831 and 721 checks, the same output and cycles as the RTL) on its own, rewritten line by line from the cell functions because Yosys cannot read it in 4 GB (`GATE_TOP_FLATTEN=stream`), with its class compiled at `-O0` (`GATE_TOP_NETLIST_OPT=-O0`, 40-minute build, 5.0 GB peak), without `wp_ldpc_dec_chk`, so its assertions on a converged decode, the coverage register and the unsatisfied count did not run on the netlist | `make gate-top` | met for eleven unit netlists together and for each large unit one at a time: `wp_frame`, `wp_eq`, `wp_sbuf`, `wp_ldpc_dec`, the `wp_det` array, and `wp_det` with its `wp_sova` netlist engines |

Top-level runs. `make test-full` passed on revision 7070066 with 507 tests
and cases and no failure (98 `tb_top` tests, `tb_sova` 31, `tb_ldpc` 19,
`tb_timing` 27 and the model self-test 332) in 783 s on five jobs, beside a
gate-level build, with most objects from the cache. In it the bench's interrupt
rule checked 1,628,083 cycles after 124 resets, 112,657 of them after a reset
within a test. The 32 tests of `make test-long` ran on
revision 3b1bd70, whose use case 1 plans are this revision's and whose design
and model differ from this revision's only in the count of columns outside
every check row, which none of their codes has, in three selections of `dv/run_tests.py` that together hold
`+test=long`: 31 passed, and `long_clean_eepr4` failed as before (Known
issues). `long_use_case_1` and `long_use_case_1_full` passed again on
revision c3ef0e4, as the use case 1 rows give. `.ci/run` (below) ran on revision cea2c8c, whose
design, model, benches and scripts are this revision's. The coverage figures of
`make coverage` are from an earlier revision.

The synthesis figures are per unit, before placement, and of revision
bc2b037, except the units changed since, whose figures the implementation
chapter gives with their revisions. The SNR of the channel model is
10 log10 of one over the total noise power (DC offset, jitter and white noise
together), with the tanh saturation level or the Lorentzian pulse peak as one.

## Known issues

Each line gives the issue and its reason. Tests that fail are also listed in
`dv/known_failures.txt`, so that `make test` and `make mutants-ci` report them
without failing.

Features not yet complete:

- Layout (`make pnr`): `wp_ldpc_enc`, `wp_timing_loop`, `wp_ctrl`, `wp_sched` and `wp_wenc` are laid out on this revision's RTL, `wp_cond`, `wp_wout` and `wp_interp` on RTL unchanged since their layouts, and `wp_agc`, `wp_metrics` and `wp_release` on revision c00ffa0 with the same RTL. `wp_det` (array logic) and the slices of `wp_ldpc_dec` and `wp_eq` have configurations but were not laid out on this revision (the `wp_sova`, `wp_frame` and `wp_sbuf` slices are laid out, and this revision's changes to `wp_frame` and `wp_sbuf` lie outside them), because one layout runs at a time and a unit takes 5 to 189 minutes on a loaded machine. None of the five large units is laid out whole.
- The gate-level check from unknown values covers, with this revision's bench, the routed netlists of `wp_ldpc_enc`, `wp_timing_loop`, `wp_ctrl`, `wp_sched`, `wp_wenc` and `wp_interp` and the synthesized netlists of `wp_frame_score`, `wp_cond`, `wp_agc`, `wp_wout`, `wp_metrics` and `wp_release`. With the earlier bench it covers the routed netlists of `wp_cond`, `wp_wout`, `wp_agc` and `wp_metrics`, the synthesized netlists of `wp_release` and `wp_det`, and the routed slices `wp_acs_slice` and `wp_sbuf_arb_slice`. The synthesized slice of `wp_ldpc_dec` (`wp_ldpc_read`, revision d8ff83f) keeps its control outputs known but fails the every-output rule on data outputs that the RTL run leaves unknown too, because the random shifts select the rotation steps of 128 and 256 lanes, which the 48-lane slice leaves undefined. The bench does not hold the shifts below 128 lanes, so the run cannot pass as it stands. The slice of `wp_eq` was not run. The routed `wp_frame_score` failed the every-output rule with the earlier bench and RTL, on data outputs unknown in the RTL run too. The correlator now has a score valid, but that routed netlist was not kept, so the fix has not been run on a routed netlist. The synthesized netlists of `wp_det` and the other slices were not run again with the new bench, whose stimulus differs. In the `wp_wout` run with the new bench the rate FIFO is never written. The top-level test on netlists runs the routed `wp_ldpc_enc`, `wp_timing_loop`, `wp_ctrl`, `wp_sched` and `wp_wenc` of this revision, and earlier eleven synthesized units of revision a879ccb, which predate this revision's changes to three of them. Of the large units, `wp_frame`, `wp_eq`, `wp_sbuf` and the `wp_det` array logic passed `clean_2g2_512` and `noisy_512` one at a time on their `make synth` netlists, with the Liberty cell functions and two-state flops from random initial values, so unknown values are not propagated at the top level. So did `wp_det` with its eight `wp_sova` netlist engines, without the branch-table checker and the engine assertions. `wp_ldpc_dec` passed both tests, `asperity_erased_codeword` and `asperity_uncovered_column` on its `make synth` netlist of this revision's RTL with `wp_ldpc_dec_chk` left out, because it reads decoder internals (implementation chapter, Large units). The `wp_frame` and `wp_sbuf` netlists of those runs predate this revision's framing check and flush input.

Failing tests:

- `long_clean_eepr4` (`make test-long`, not in CI): the first of its four noiseless sectors (Lorentzian channel at 1.5 Gb/s with EEPR4 and the bench's own settings, the first gate after reset) is not converged after four global iterations, and its data differ from the written data. The model fails the sector in the same way, so design and model still agree bit for bit. The test passed on revision 430afb9 and fails on revision 42fce73. On copies of 42fce73, taking back the rounded integral step of the timing loop (and keeping the accumulator load) makes the test pass again, although that first sector then needs four global iterations, while taking back the accumulator load alone leaves it failing. So the rounded integral step turns a marginal noiseless sector into a failure on these untuned settings. The cause inside the loop was not found, and the invariant that noiseless input decodes exactly does not hold for this test until it is.

Targets missed:

- `.ci/run` took 102.1 minutes (6,124 s) on six cores (`taskset -c 2-7`) and 168.9 minutes (10,134 s) on two cores (`taskset -c 0,1`) on revision cea2c8c, the two runs started together on one eight-core machine, with the decoder's gate-level build (three jobs) beside them for their first 50 minutes. That two-core figure is over the 120-minute limit of a landing, so a two-core CI machine as loaded as this one would land nothing. On two cores `make mutants-ci` took 5,136 s. Revision 8670e71, one test and two `tb_ldpc` cases fewer, took 74.1 minutes (4,448 s) on six cores and 121.9 minutes (7,312 s) on two cores, started together, with a `make test-full` beside the two-core run for its last 10 minutes, so most of the growth comes from the heavier load. Earlier, 55.2 minutes (3,313 s) on six cores on revision 29800e3, and 57.6 minutes (3,455 s) on six cores and 106.8 minutes (6,407 s) on two cores (`taskset -c 0,1`) on revision c726e3a, the two runs side by side on one eight-core machine, against the aim of half an hour and the 60 minutes kept as the limit on two cores. On two cores on c726e3a lint, elab and formal took 220, 626 and 1,353 s beside `make test` (1,640 s), `make coverage-ci` (1,369 s) and `make mutants-ci` (3,398 s). Earlier figures: 67.0 minutes on eight cores beside a layout on revision 72e775e, 57.9 minutes on eight cores on revision b55e082, and 83.4 minutes on two cores on revision bc2b037 (72.9 on 2d84c8a, 110.4 on 88783b4). How much the runs beside them slowed the two-core runs was not measured, so their figures are upper estimates of a quiet two-core machine's. Since 88783b4 `make coverage-ci` instruments only `rtl/` (`dv/cover_rtl.vlt`), and `.ci/run` keeps lint, elab and formal running beside every target. Alone, `make test` takes 540 s on two cores and `make lint`, `make elab` and `make formal` 42 s, 186 s and 869 s on one core, so much of the time is the targets sharing two cores. `make mutants-ci` is the largest part (5,136 s on two cores on cea2c8c): a fault that changes the layout of the design's generated class (M30) changes a header that every generated file includes through the precompiled header, so its row recompiles the whole bench, including the bench's test tasks at -O0 (about 40% of a `tb_top` build's CPU time), while most rows take nearly every object from the cache. `make coverage` (toggles and cover points over `+test=all`) stays out of `.ci/run`. It took 77.7 minutes, two tests at a time on a shared machine.
- Sync at the zone table's 20 dB in the model's zone check, which starts every trial from a reset front end: the mark is found in 97.7% of 300 trials on the tanh zone at 0.9 Gb/s on revision 4a217c5, and on every zone the timing holds over the whole codeword in only 47% to 89% of the trials (the verification chapter gives the figures of revision c8a4433). At the top level the same zone files find at least 994 of 1,000 marks at 20 dB. The requirements give no noise level for this statistic, and 20 dB is kept as the reference.
- The fixed-point loss was traced to the equalizer's applied gains, which truncate accumulators that were loaded exactly on a step at the gate edge, and to the timing loop's integral step, which truncated too. Both are now rounded (accumulators loaded half a step up, integral step rounded half up) in the specification, the model and the RTL. On the tanh zone at 2.2 Gb/s with 512-byte sectors the loss is 0.13 dB at FER 1e-2 (95% interval -0.02 to 0.29) and 0.25 dB at BER 1e-3 (0.06 to 0.47), so the BER target is met on the estimate but its interval reaches past 0.3 dB. On the tanh zone with 4 KiB sectors the loss is 0.30 dB at FER 1e-2 (0.08 dB to open) and 0.17 dB at BER 1e-3 (0.03 to 0.74, open), on 63% of the planned sectors (budget 15,000 CPU seconds), so neither is shown within 0.3 dB at 95%. There the slips of both chains are about equal, and the difference is 18 sectors in which the bit-true front end finds no mark against none in the floating-point chain, for a cause not yet investigated. On the Lorentzian EEPR4 zone at 2.2 Gb/s the bit-true chain is ahead of the floating-point chain by 0.58 dB at FER 1e-2 (-0.89 to -0.24) and 0.54 dB at BER 1e-3 (-1.21 to -0.16), because the floating-point front end still slips more often there (61 against 35 failed sectors of 5,000 at 23 dB, all slips), so it is not a tight reference on that zone and the sweep's gap checks, which fail a gap beyond 0.3 dB either way, fail. The cause of the remaining floating-point slips was not found. Every failed sector of these runs is a timing slip (verification chapter, Measured loss). The slower tanh and Lorentzian zones were not run again after the changes, and their pilots of earlier revisions stand (see the ADC cost line below).
- The hard sector of use case 1 finishes at 4.40 to 4.46 sector times (4.58 at full load) against the architecture's estimate of about 3.8. Nothing is cut, because finished followers wait in the decision stores.
- The detector pass takes 5,783 cycles against the budget of about 5,700. No window waits for a seam any more, but every window spends about 30 cycles beyond its steps and its flush against the 25 of the budget, and the first round starts its eight windows five cycles apart, which the last engine carries to the end of the pass.
- The top level is not synthesized as a whole, because it needs more than 13 GB flattened. The units are synthesized one at a time, and their netlists are linked and timed as one by `make sta-core`.
- The layout constraints keep 500 ps at every port and do not carry the budget splits of the synthesis constraints, so a unit's layout does not check the split outputs (for example `wp_ldpc_enc` `buf_addr` against 650 ps).

Exclusions, waivers and assumptions:

- Without its exclusions, line coverage of two units is below 90%: `wp_metrics_count` (88.9%) misses its saturation line, which needs 2^32 events in one interval and cannot be reached from the ports in a simulation of useful length, and `wp_ram_sp` (22.7%) counts its elaboration-time shape functions as lines. Both are in the exclusion list with these reasons. `wp_sched_queue` is at 94.4%, with the front-end report of a waiting entry and its drop still unreached. The verification chapter gives the reason for every uncovered line.
- The cover point `write_underrun` is never hit, because UNDERRUN cannot be raised from the ports. It is excluded with that reason.
- No mutant row is waived. The three rows that survive their benches (M07, M14 and M37) are proved equivalent by eqy in every mutant run.
- The minimum input delay of the layout constraints assumes that the clock skew between units stays within 35 ps at the fast corner. The core is not laid out whole, so no clock tree of the whole core checks it. The core's own inputs rest on the same assumption for the integrator's launching flops, which the interface specification states under Port timing. The maximum input delays count from the ideal edge at each unit's clock port, which is the reference of the latest times under Port timing, so a layout credits input setup paths with the unit's own clock insertion delay and starts its output paths that much late, and hold is checked against the unit's own earliest flop rather than the whole core's. The interface specification states the range of these insertion delays and what a different tree in the whole core does to the latest times. Only `wp_ldpc_enc` has routed insertion delays; the other units' figures come from a second run stopped at the clock tree, on RTL equal to that of their layouts, and are higher than routed ones (by 46 to 68 ps on `wp_ldpc_enc`).

Design weaknesses found by review, proof or probe:

- The framing check of the backup mark ends a few noisy sectors as no sync that found their mark before it. On the tanh zone files at 20 dB, `long_sync_tanh_2g2_20db`, `long_sync_tanh_1g5_20db` and `long_sync_tanh_0g9_20db` find the mark at its first opportunity in 996, 999 and 994 of 1,000 trials on revision 828e786 (994, 1,000 and 994 on revision 3b1bd70), against 1,000 of 1,000 on revision 42fce73 before the check, and `tb_timing` `sync_tanh_2g2_20db` in 994 against 997. All stay above the 99% of the requirement. Whether the lost sectors had been framed at the true position before the check was not examined.
- A codeword framed at a wrong offset, by either mark and however far off, is kept from converging by the parity pattern and not by the framing: about a third to a half of its parity bits are wrong, because each row of the pattern differs from each of its rotations in at least 124 of 384 bits. Such a sector runs its whole iteration budget and leaves not converged, unless its primary hit is one or two bits off with the backup mark readable, which the framer ends as no sync. A probe of the bit-true model, outside the project's tests, ran the whole read chain on 74,426 sectors with marks written late, early or destroyed, random marks with SYNC_TOL up to 7, noise up to 3.5 ADC steps, the 512-byte, NB 14, 4 KiB and MTR codes, PPER zero and not, block code and precoder on and off. 51,114 of them were framed at a wrong offset and none converged (the fewest unsatisfied checks was 49), while the same probe on the model before the pattern found 134 sectors good with other data in 700. In the tests, `misframe_backup_late` and `misframe_primary_late3` and the model self-test show it on fewer cases.
- A zero APP value decides no bit, so a decode ends not converged while a check row still holds a bit with APP 0, even where deciding such bits as 0 would have given the written data. A probe of the bit-true model, outside the project's tests, ran 2,736 whole-chain sectors with asperities erasing 1% to 100% of the codeword on the 512-byte and 4 KiB tanh and Lorentzian zone files, with random data and with the first 16 coded bits 0. The 20 sectors that had left good with other data (all wholly erased, on the tanh 512-byte zone) leave not converged, and one sector that had left good with the written data (698 bits erased, whose zero values were decided right by chance) leaves not converged as well. On 20,400 noisy sectors of the same zones without an asperity no outcome and no global iteration count changed, and two sectors took one more local iteration, because a value written back as zero and overwritten later in the iteration now holds the stop.
- `long_use_case_1_op` now lowers the SNR to 24 dB, where the model's two failed sectors are front-end failures (one truncated, one without sync), so its check that a not-converged sector leaves once, in order and flagged has no such sector to apply to. It was the same on revision 1e44037, before the zero-value rule.
- A probe dropped, one at a time on copies of the tree, each other reset assignment of the global, APB response and command registers of `wp_ctrl` and ran `+test=ci` and `apb_irq_reset` on the bench's seed. Ten of the fifteen faults pass both: the resets of `flush_reg`, `met_snap_reg`, `xfer_reg`, `error_reg`, `rdata_reg`, `metrics_sel_reg`, `cmd_wait_reg`, `cmd_op_reg`, `cmd_done_reg` and `cmd_ok_reg`. Whether and in which cycle after a reset each can show at the ports was not analysed, and none has a row in the mutant table. The kills of the `hold_en_reg` and `wfault_reg` drops came from data-path tests and may depend on the power-up value of the seed.
- FAIL is raised from the outcome of a packet as it leaves, while MET_FAILS counts the outcome at the hand-over to the release, as the register map specifies. A packet that a flush turns to flushed in the release therefore sets FAIL without being counted in MET_FAILS.
- At a datapath flush the sector buffer drops the decoder's load responses in flight but still answers engine and release reads, because the detector array waits for every read it issued and the release reads a flushed packet to its end.
- On the timing bench's own tanh channel and settings (EQ_MU 2, 4,224-bit codewords) the equalizer accumulators loaded half a gain step up lost more codewords than the load on a step: 75 against 48 of 4,000 at 23 dB, 30 against 16 at 24 dB and 13 against 4 at 25 dB (`make build-model_selftest`, then `build/model_selftest/Vmodel_selftest --slip-scan SNR 4000`). The accuracy sweep on the tanh zone file at 2.2 Gb/s finds the opposite with both changes in place: on 3,000 sectors at each of 24, 25, 26 and 27 dB the bit-true chain failed 100, 45, 18 and 6 sectors and the same chain with the load on a step 126, 70, 26 and 13 (`make accuracy ACCURACY_ARGS="--workers 5 --zone tanh_2g2_512 --points 24,25,26,27 --sectors 3000 --seed-base 8000000 --subst tapstep"`, revision 297c843). The bench's channel differs from the zone file in its settings (EQ_MU 2 and its own AGC target), and why the load helps on one and hurts on the other is not known. `tb_timing` `slip_tanh_24db` holds one sector that slipped with the load on a step and does not show that slips are rarer.
- The last bits of the window before a carried window (one seam in eight of a later pass) are decided from the samples up to the seam only, as at the end of a sector, which costs some detection quality there. Its effect on the error rate was not measured.
- The end mask relies on the branch table's reachability rule of the detector chapter (every state reaches every reachable state in exactly eight steps). Its generator checks it for the rate-6/8 test table, and it holds for any table with every branch enabled, but the core does not check a loaded table against it. A table that breaks it can still give a seam conflict, which the array reports.
- The model self-test runs 40 noisy MTR later passes and a 4 KiB later pass through the end mask and carried windows without a seam conflict, but with the end mask taken out of a copy of the model, 400 such passes gave no conflict either. The need for the mask is therefore shown not by the self-test but by the top-level runs that saw conflicts before it (`metrics_stalls`, `mtr_noisy_25db`) and by the `tb_sova` cases `seam_later_noisy` and `seam_later_mtr`. A search of the model without the end mask found them among four conflicting seeds in 3,000 without the table and two in 3,000 with it, and the design before the mask stopped on `a_seam` in the first of them.
- The zero-phase start is near the best a two-window estimate can do with the 96 usable preamble bits, so at 20 dB its frequency error stays near 0.1% rms at 2.2 Gb/s, where the band-limited preview table does not apply. The loop pulls the rest in after the mark.
- The mark gear is fixed at twice the tracking gain and four times its integral gain, which makes the loop noisy with the recommended gains: in `tb_timing` at 20 dB with EEPR4 (KP_TRK 6, KI_TRK 12), MRK_LEN 4 found the mark with an intact codeword in 997, 998 and 996 of 1,000 trials at 2.2, 1.5 and 0.9 Gb/s against 1,000, 999 and 1,000 without it, on revision 71049ab (`make bench-tb_timing PLUSARGS="+only=sync_2g2_20db,sync_1g5_20db,sync_0g9_20db +mrk_len=4"`). `make test-full` on revision 158f40c gives 1,000, 999 and 999 without it, and the run with the gear was not repeated. Zones must pick MRK_LEN from sync trials, and the bench runs with MRK_LEN 0.
- The 6-bit ADC cost was measured on the 2.2 Gb/s zones: 0.33 dB at sector failure rate 1e-2 (95% interval 0.17 to 0.54) and 0.22 dB at detector BER 1e-3 (0.04 to 0.45) on the tanh zone with 512-byte sectors, and 0.19 dB (-0.06 to 0.48) and 0.35 dB (0.07 to 0.91) on the Lorentzian zone (verification chapter, Measured loss). The 60-sector pilots of the slower zones do not resolve it.
- The mean DC loop integrates the samples before the MR-asymmetry stage, so the DC that the correction itself adds is seen only by the baseline loop, and a zone that uses the mean loop alone can carry that offset. This follows from the rule and was not measured.
- The baseline loop measures the DC through the equalizer, so it sees nothing on a target without DC response (EEPR4), where the mean loop (DC_SHIFT) must be used. Its gain depends on the AGC gain and the equalizer's DC gain, so BLC_SHIFT must be chosen per zone, and a shift that is too small makes the loop ring.
- TA_THR counts half ADC steps of the cycle mean and reaches 31.5 steps, above the ADC's range. Detection still looks at one cycle's four samples, so with the saturation level near the top of the ADC range an asperity is flagged only in cycles whose mean it drives past the threshold, and TA_EXT must bridge the cycles between hits. This follows from the rule and was not measured at a full-range zone scale.
- The zone check (`gen_zones --check`) starts every trial from a reset front end unless `--carry` is given, so by default it cannot see state held across read gates. The loss sweep also starts every sector from a reset front end, so the baseline loop's carry-over does not enter its figures.
- The operating points of the tanh zones are the first 2 dB pilot point without a failed sector in the floating-point chain (30 or 60 sectors a point), so they are coarse.
- The floating-point chain's sector failure rate of 1e-2 was measured on 512-byte sectors (28.0 dB), not on the 4 KiB outer zone. On that zone the model fails none of the 24 sectors of `long_use_case_1_op` from 28 down to 25 dB, so the run lowers the SNR until the model fails a sector and runs at 24 dB on revision d8ff83f (and on 1e44037), where the model's front end loses 2 of 24 sectors (one truncated, one without sync) and the design leaves them the same way, below the zone's unmeasured operating point.
- Only the use case 1 runs, `next_sector_4k`, `dc_offset_tanh`, `mra_tanh`, `edge_list_short`, `noiseless_zones_512`, `noiseless_zones_512_swap`, `noiseless_zones_4k`, `long_eepr4_seams` and the sync tests on zone files load a zone file. The other top-level tests program the bench's own starting settings, which give exact decoding on noiseless channels but are not tuned.
- The zone generator designs the equalizer on plain bit-rate samples, so at 0.9 and 1.5 Gb/s, where both interpolator paths filter with `hb`, the taps start a little off and the LMS takes up the roll-off above a quarter of the ADC rate.
- With the timing chapter's recommended EEPR4 gains (KP_TRK 6, KI_TRK 12) the noiseless 4 KiB sector of the Lorentzian zone at 2.2 Gb/s does not converge in the model (nor with KP_TRK 5, or KI_TRK 11 to 14). The generator weakens KP_TRK to 7 there, with which both noiseless sectors decode exactly.
- The floating-point front end follows the scaled loop, `hb` band-limiting (in the zero-phase start as well), the baseline wait and the baseline window, but not the 4-step bound, which is a fixed-point limit. It takes the wait as samples from 200 cycles into the gate, the figure the timing chapter gives, and the window around zero, because every sector of the loss sweep starts from a reset front end. It decides in the equalizer's output beats and fits the preamble rotation to the window the equalizer chapter gives. Before this revision it fitted the rotation three samples early, which after a zero-phase jump of nearly one bit misled the timing loop and gave the floating-point chain a floor of about 1% failed sectors on the Lorentzian zone. The loss figures above were measured with the corrected front end.
- An asperity alone rarely gives use case 1 a sector that needs exactly four global iterations (none in 320 seeds at 4 to 14 times the settled level), so each hard sector also carries its own count of written-in errors. `+test=uc1_search +uc1_flip_edge=64` finds that count by bisection, as the largest count the model still decodes. A single flip separates four global iterations from a failure, so a front-end or model change will probably move the plan. The tests then fail on the model's plan before the first gate, and the search (with `+uc1_plain` for `long_use_case_1`) must be run again.
- With the block code on, write intake takes floor(16/m) codewords (12 to 16 data bits) a cycle, so a 64-bit beat takes four to five cycles, and the codebook is held twice in macros with a flop copy of its 32 low entries. `wphy_valid`, `wphy_nrz` and `wphy_precomp` come combinationally from the rate FIFO head.
- UNDERRUN cannot be raised from the ports while the core works as specified, so no test raises it.
- The write path keeps its own copy of the edge list (about 17 kbit) beside the decoder's. Both copies mark the end of the list the same way, but nothing checks that they hold the same entries.
- The decoder's write order before `dec_done_valid` (scheduler chapter, Write and read order) is checked in simulation only, by the port checkers `wp_ldpc_dec_order_chk` and `wp_sbuf_order_chk`, and is not proved, because the formal harness holds the scheduler alone. The checkers take the buffer's one-cycle write latency from the specification and cannot see the macro write itself. Release reads are compared with a copy of the decision words written, but the extrinsic words that engines read back are not, because the packing of `drd_rsp_data` is not given at the port. The detector-side assertions of `wp_sbuf_order_chk` (`a_dld_after_dwr_word`, `a_dwr_after_dld`) have not been shown to fail with a planted fault. The store task's strengthening invariants `a_dec_open_store` and `a_rel_open_store` have no twin in the bound checker.
- The decoder's APP macros read in every cycle of the reading states, stall cycles included, which costs read power but no cycles. Assertions compare the registered control copies of the decoder's macros, and the other units' copies are not compared.
- A read gate is lost only once more than 4 x 65,535 overruns wait at a full order queue, and overrun packet lengths are exact only while fewer than 256 sectors are outstanding.
- Tables outlast a reset, so a `tb_top` test that follows one which loaded the same code skips its own load. Its sectors then lie elsewhere on the continuous track and it runs fewer checks (`long_clean_0g9_4k` runs 71 checks after `write_readback_4k` and 355 alone), though with the same outcome.
- `long_clean_eepr4` runs the Lorentzian channel with EEPR4 on the bench's pass-through equalizer, without a designed front end, so its first noiseless sector needs four global and five local iterations.
- The gate-level runs drive random inputs with four draws of the settings, so they do not reach every gate and are no equivalence check. In a copy of the routed `wp_agc` netlist an XOR of the gain arithmetic changed to an XNOR passed 3,000 cycles with one draw of the settings and fails with four.
- MET_LOWREL is compared over several global iterations only on lone sectors, which all ran their full budget. The snapshot rule for packet events cannot be seen from the ports, so those counters are checked over two neighbouring intervals together. The bench's stall count does not cover layers of more than 54 edges or decodes that were cut, flushed or ended by an edge-list error.
- COMMIT does not compare a zone's MB and NB with its edge bank. A list with fewer than MB layers, or with a column at or beyond NB in its first MB layers, ends every decode in its first local iteration, but a zone with a smaller MB or a larger NB than the loaded code is decoded as the code that its first MB layers over NB columns form, and its sectors leave as that code decodes them. A column of such a zone that no check row reads has no protection from the code, so its bits are decided from their input LLRs alone, and a zero LLR there keeps the sector from leaving good (it counts in UNSAT). The model's top-level replay takes only a zone whose NB and MB are those of the bank's code file (`wp_dpi_replay` refuses another NB and decodes every layer of the file), so a zone with a larger NB or a smaller MB than its code is compared with the model in `tb_ldpc` (`uncovered_nb`) and not at the top level, where `asperity_uncovered_column` uses a list whose own NB and MB leave a column uncovered.
- Progress is checked only as a bounded run (a bound of 49 cycles to a depth of 73) with a budget of one global iteration and no retry. PDR did not decide it within 17 minutes, larger budgets and retries are checked only by the simulation twin, and a deadlock that first shows after 73 cycles (a decoder that stays busy after a decode of slot 1, planted in a copy) passes the run.
- When the detector array's jobs spread over more than half the sequence space, it orders them by acceptance instead of by age, so the oldest sector can lose its priority for as long as the spread lasts. No test reaches such a spread.
- The one-read one-write RAM check compares the wide register files (over 128 bits) only at the edges of every possible macro column, 46 and 64 bits wide, because the whole word makes the bounded proof take hours.
- The tentative detector's 18-bit pair metrics and 19-bit sums rest on the bound that the equalizer chapter derives from the tap and sample ranges. No bench drives a target or taps at the ends of their ranges.
