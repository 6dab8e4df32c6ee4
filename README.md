# Waipu-RDC

Waipu-RDC is the read/write channel digital core of a nearline
perpendicular-recording disk SoC. It runs on one 600 MHz clock, takes four
6-bit ADC samples per cycle, and delivers each sector's user data on a 64-bit
AXI4-Stream port with the sector's status in TUSER. Firmware programs it over
APB4.

```
adc_data ─► wp_cond ─► wp_interp ─► wp_agc ─► wp_eq ─► wp_frame ─► wp_sbuf ◄──► wp_det (8 SOVA + DDNP)
 4 x 6 b    DC, MRA,   NCO, 64-phase  gain    10 taps,  preamble,   4 slots        ▲
            TA flag    polyphase, ZPS         LMS       sync marks  6 stores  ◄──► wp_ldpc_dec (384 lanes)
                          ▲                     │                       │
                          └── wp_timing_loop ◄──┘                       ▼
                                               wp_sched (order queue,  wp_release ─► m_axis (64 b, TUSER)
                                               budgets, cut, hold)     (block decode, descramble)
apb ─► wp_ctrl (registers, zone shadow, table banks, interrupt), wp_metrics
s_axis, wphy_* ─► write path (specified, not yet built)
```

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Ports, sector format, code conventions, TUSER, zone and table rules, error cases |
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
a C compiler, GNU make and Python 3. The test command is

```
make lint elab test
```

which `.ci/run` calls on a clean clone. The other targets are listed below.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/wp_top.f`) |
| `make elab` | Yosys elaboration of the whole design, failing on a latch, loop, undriven or multiply driven net |
| `make test` | Model self-test and every bench, with one closing count |
| `make test-long` | The long top-level runs |
| `make bench-tb_ldpc` (or another bench) | Build and run one bench |
| `make model-selftest` | The reference model's own checks |
| `make accuracy` | Fixed-point loss sweep of the model (about 15 minutes) |
| `make acs-slice` | Synthesis and timing of one 16-state ACS slice |
| `make synth` | Unit synthesis and slow-corner timing |
| `make formal` | SymbiYosys proofs of the scheduler |

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
