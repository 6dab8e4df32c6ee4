Reference model
===============

The reference model is a bit-true C model of the read path and of the codes
that the tests load. It was written from the specification chapters alone, and
the testbenches take every expected value from it. It also generates the ADC
samples of the recording channel, so one set of C files both drives the design
and predicts its output. Every entry point takes ints, doubles, strings and
pointers to char or int arrays, so you can import it over DPI-C without
wrappers. Tables and channels are held behind integer handles.

The model lives in ``dv/model`` with its API in ``dv/model/wp_model.h``, where
each function has a one-line description. The generators of the test inputs
live in ``dv/gen`` and their output in ``tests/cases``.

Parts of the model
------------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - File
     - Models
     - Main entries
   * - ``wp_code.c``
     - Code files, codeword layout (PPER), parity pattern, LDPC encoder from
       the dual-diagonal parity part, syndrome, unsatisfied rows and the
       columns outside every row that hold a zero
     - ``wp_code_load``, ``wp_layout``, ``wp_parity_pattern_apply``,
       ``wp_ldpc_encode``, ``wp_ldpc_syndrome``, ``wp_ldpc_unsat_rows``,
       ``wp_ldpc_unsat_columns``, ``wp_dpi_code_open``
   * - ``wp_ldpc.c``
     - Layered normalized min-sum decoder with the exact arithmetic of the
       interface specification, parity pattern on its input and extrinsic
       output, detector a priori scaling
     - ``wp_ldpc_decode``, ``wp_apriori``, ``wp_dpi_ldpc_decode``
   * - ``wp_chain.c``
     - Scrambler, block code with inverse table and valid flags, write
       chain to written codeword bits, precoder, release chain to user data,
       TUSER
     - ``wp_write_codeword``, ``wp_release_data``, ``wp_tuser_lo``
   * - ``wp_write.c``
     - Write path: elimination encoder, written sector with its framing and
       precoder, precompensation codes
     - ``wp_write_sector_bits``, ``wp_write_precomp``,
       ``wp_dpi_write_sector``
   * - ``wp_mtr.c``
     - Branch-enable tables, the constraint checker, table positions of a
       sector
     - ``wp_branch_violation``, ``wp_branch_positions``
   * - ``wp_det.c``
     - SOVA detector: DDNP branch metrics, wrap-around ACS, emission rule,
       Hagenauer update, windows and seam states
     - ``wp_det_window``, ``wp_det_pass``, ``wp_det_cfg_from_bind``
   * - ``wp_replay.c``
     - A sector's global iterations from its stored samples to user data
     - ``wp_replay_sector``, ``wp_dpi_replay``
   * - ``wp_fe.c``
     - Conditioning, interpolator with ZPS, AGC, equalizer, timing loop and
       framer, cycle by cycle with the specified latencies
     - ``wp_fe_open``, ``wp_fe_cycle``, ``wp_fe_cfg_from_words``, and for the
       accuracy sweep ``wp_fe_substitute`` and ``wp_fe_trace``
   * - ``wp_channel.c``
     - Recording channel, noise, asperity, asymmetry and ADC, sector bit
       layout, equalizer tap design
     - ``wp_ch_open``, ``wp_ch_push``, ``wp_ch_pull``, ``wp_sector_nrz``
   * - ``wp_float.c``
     - Floating-point detector and decoder, and a sample path with known bit
       instants that gives fixed-point and floating-point samples of one
       channel run
     - ``wp_float_det_pass``, ``wp_float_ldpc_decode``, ``wp_path_samples``
   * - ``wp_sinc.h``
     - Windowed-sinc weights at a fractional delay, used by the front end's
       substituted interpolator and by the floating-point chain
     - ``wp_sinc_weights``
   * - ``wp_zone_settings.c``
     - Front-end fields and channel lines of a zone file, for the self-test
       and the accuracy sweep
     - ``wp_zone_settings``
   * - ``accuracy/wp_accuracy.c``
     - The SNR sweep that measures the fixed-point loss (its own program,
       not part of the self-test)
     - ``make accuracy``

Calling the model
-----------------

All bit arrays are in media order with one bit or one LLR per char. A code is
opened once and used by handle:

.. code-block:: systemverilog

   import "DPI-C" function int wp_dpi_code_open(input string path);
   import "DPI-C" function int wp_dpi_code_word(input int h, input int i);
   import "DPI-C" function int wp_dpi_ldpc_decode(input int h, input int pper,
       input int coded_bits, input int lbud, input int stop_after,
       input byte llr[36864], output byte ext[36864], output byte hard[36864],
       output int iters, output int unsat);

The writers (``wp_write_codeword``, ``wp_write_codeword_gf2`` and
``wp_write_sector_bits``) give the written bits ``m``, which carry the parity
pattern of the interface specification. The decoders take detector LLRs of
``m``, give extrinsic LLRs of ``m`` and hard decisions of the codeword bits
``c``. ``wp_ldpc_encode`` gives ``c``. To turn ``c`` into ``m`` or back, call
``wp_parity_pattern_apply``.

The decoders stop and count UNSAT by the rules of the interface
specification. In the stop rule a zero ``q`` counts as a 0 in the parity of
the rows that read it, and only a zero APP value written back keeps the
iteration from converging, because the write-back of a zero ``q`` gives that
bit its value. UNSAT counts a row that holds a zero final APP value as
unsatisfied whatever its parity. A column that no edge of the code names is
read by no row and keeps its input LLRs, so UNSAT adds one for every such
column whose final values include a zero. The stop rule does not look at
these columns. The floating-point decoder applies all three rules to values
that are exactly zero, which is what an erased LLR loads. Because
the hard decisions do not show zero values, a decode can report more
unsatisfied rows than ``wp_ldpc_syndrome`` finds in its decisions, but never
fewer. ``wp_ldpc_syndrome`` counts the odd-parity rows only, which is the
check you want for a written codeword.

``wp_dpi_code_word(h, i)`` returns the APB word of edge ``i`` for the edge-list
window, and ``i = -1`` returns the EDGE_PARAM word, so a testbench loads a bank
straight from the code file. A decode with ``stop_after = L`` runs at most
``L`` local iterations, which is how you replay a decode that the scheduler
cut. ``stop_after = 0`` gives the final pass of a decode cut before its first
iteration.

The decoders take NB and MB from the code record and decode with every edge
it holds. To model a zone whose NB is larger, or whose MB is smaller, than the
loaded code uses, you give them a record with the zone's NB and MB and the
first MB layers of the list. ``wp_code_check`` rejects such a record when its
parity part is no longer in the last MB columns, but the decoders do not need
it to pass.

The detector calls take their settings as an int array indexed by the
``WP_DC_*`` constants. You can fill it from a binding record and a
branch-table bank with ``wp_det_cfg_from_bind``. ``wp_det_window`` runs one
window with the seam state reported by the next window (or -1 for a free
end) and returns the seam state of its own, so a unit bench can check any
window in any order. ``wp_det_window_run`` also takes the start state of a
carried window and returns the end state it used. ``wp_det_pass`` runs a
whole pass. It first runs the windows that end before a carried window,
because their end states start the carried windows, and then the others from
the last window back.

``wp_replay_sector`` is the model of the back end for one sector. With the
GLOBAL and LOCAL counts of the sector's TUSER it runs that many detector
passes and decodes, the last one cut to LOCAL iterations, and returns the user
data, the status fields and the LLRs of the first pass. With LOCAL = -1 it
runs freely up to the given global budget, which gives the counts of a sector
that was never cut. It flags a mismatch when the counts cannot be right, for
example when an earlier global iteration already converged. It also counts the
detector LLRs of magnitude below 4 over every pass it runs
(``WP_RS_LOWREL``), which is the expected MET_LOWREL of the sector.

TUSER bit 7 changes during a packet. ``wp_release_invalid_beats`` (or
``wp_dpi_invalid_beats`` with handles) gives its value on every beat from the
decisions in media order. A block codeword counts from the beat that carries
its first data bit, so the flag of a beat covers every codeword that has
started by the end of that beat.

The front-end model is stepped once per clock with the ``adc_data``,
``rgate`` and ``fe_cfg`` values of that cycle. It returns every unit output of
the same cycle (``cnd_*``, ``ip_*``, ``ip_zps_*``, ``ag_*``, ``agc_gain``,
``eq_*``, ``tl_*`` and the framer outputs) in an int array indexed by the
``WP_FO_*`` constants, so a testbench compares each unit port cycle for cycle.

The front-end metric group is not computed by the model itself. The top-level
bench forms it from these outputs as the register map defines it: the squared
equalizer error of every non-erased sample from one done report to the next,
the timing-detector magnitude of every counted gated beat, and ``tl_freq``,
``agc_gain`` and the sync-mark mismatches in the done report's cycle.

Test inputs
-----------

Every file in ``tests/cases`` names its generator and command in its first
line. Run the generators from the repository root to rebuild them.

.. list-table::
   :header-rows: 1
   :widths: 22 13 65

   * - File
     - Generator
     - Content
   * - ``code_4k.code``
     - ``gen_codes.py``
     - 8 x 96 blocks, 281 edges, 35 or 36 edges per layer, PSHIFT 97, PROW 4
   * - ``code_512.code``
     - ``gen_codes.py``
     - 4 x 16 blocks, 45 edges, 11 or 12 edges per layer, PSHIFT 141, PROW 1
   * - ``code_512_nb14.code``
     - ``gen_codes.py``
     - 3 x 14 blocks, 40 edges, 13 or 14 edges per layer, PSHIFT 141,
       PROW 1, for the misframe and flush tests
   * - ``code_512_nb14_uncovered.code``
     - ``gen_codes.py``
     - ``code_512_nb14.code`` without the edges of column 0, 37 edges, 12 or
       13 edges per layer, so codeword bits 0 to 383 lie in no check row
   * - ``code_mtr.code``
     - ``gen_codes.py``
     - 4 x 20 blocks, 57 edges, PSHIFT 59, PROW 2, for CODED = 5,464
   * - ``code_4k_bad.code``, ``code_512_bad.code``
     - ``gen_codes.py``
     - The same codes with every layer in reverse order, so each layer reads
       the column shared with the previous layer first
   * - ``mtr_a.cb``, ``mtr_b.cb``
     - ``gen_mtr.py``
     - 64-word 6-to-8 codebooks, the first admitting runs of three
       transitions over x1 x0 y7 and the second over x0 y7 y6
   * - ``mtr_branch.bt``
     - ``gen_mtr.py``
     - Branch-enable table of 8 positions, position 0 at y7
   * - ``split.cb``
     - ``gen_split.py``
     - 256-word 8-to-10 codebook, the eight data bits followed by two zeros
   * - ``split_branch.bt``
     - ``gen_split.py``
     - Branch-enable table of 10 positions that forbids a one as the newest
       bit at positions 8 and 9
   * - ``perm_m1.cb`` to ``perm_m8.cb``
     - ``gen_perm.py``
     - Rate-one codebooks with n = m, each codeword the data word rotated
       left by one bit with its last bit inverted

The codes are quasi-cyclic with Z = 384 and weight-3 systematic columns. Each
systematic shift is redrawn until it closes no 4-cycle. In the 4 KiB code no
systematic column sits in two neighbouring layers (layer 7 counts as the
neighbour of layer 0), so only the dual-diagonal columns link neighbouring
layers. With four layers that is impossible, and the 512-byte and MTR codes
share systematic columns between neighbours. With three layers every
systematic column sits in every layer. In the good order each layer
starts with the dual-diagonal column it shares with the next layer and ends
with the one it shares with the previous layer. The bad variants decode to the
same result, because the order of edges within a layer does not change the
arithmetic.

The codebooks follow "PRML detection with modified trellis for MTR code",
section 2. Each word has at most two consecutive ones, codebook A has no word
that starts with 11 and codebook B no word that ends with 11, and of the 125
candidates the 64 with the shortest zero runs are kept. The longest run of
zeros in any concatenation is then 5 bits for codebook A and 6 bits for
codebook B. The branch table has the exclusions
of section 3 of that document. At y7 it disables the transition patterns 1110
and 1111 (equations 1 and 2 restore 0111), at y6 only 1111 (equations 3 to
6), at y5 the patterns 0111 and 1111 (equations 7 and 8), and at y4 to y0 all
three j = 2 patterns. A transition pattern is the precoder input over the four
newest branch bits, so each pattern disables two of the 32 branches. The
generator checks every pair of codewords against the table and prints the
runs of three that each codebook actually produces.

The rate-8/10 pair exists to split codewords with parity. A 384-bit block
holds 38.4 codewords of 10 bits, so a parity block after 4, 8 or 12
systematic blocks starts at codeword position 6, 2 or 8, and the table must
resume there after the block. If the detector restarted the position or
counted parity bits, the two forced zeros would land on data bits. The
generator checks the seam reachability rule with the checker of
``gen_mtr.py``.

Channel
-------

The channel turns NRZ bits into 6-bit ADC samples at 2.4 GS/s. You push the
bits of sectors and gaps in order and pull the samples, four to an
``adc_data`` word. The figures come from "PRML detection with modified trellis
for MTR code", section 4.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Parameter
     - Default
     - Meaning
   * - KIND, DENSITY
     - tanh, 1.5
     - Perpendicular tanh transition response with T50/T = DENSITY, or the
       Lorentzian pulse with PW50/T = DENSITY (2.5 in the reference). The
       density is taken per channel bit.
   * - SNR_DB
     - 20
     - 10 log10 of 1 over the total noise power, with the saturation level
       (tanh) or the isolated pulse peak (Lorentzian) as 1.
   * - DC_FRAC, JITTER_FRAC
     - 0.10, 0.15
     - Share of the noise power that is a DC offset, and share of the rest
       that is transition jitter. The remainder is white Gaussian noise.
   * - RATIO, FREQ_OFFSET, PHASE
     - 2.4/2.2, 0, 0
     - ADC samples per written bit, relative offset of the written bit
       period, and the time of ADC sample 0 in sample periods.
   * - ADC_SCALE
     - 16
     - ADC steps per unit of amplitude. Samples are rounded and clipped to
       -32..31.
   * - MRA
     - 0
     - Quadratic head asymmetry, ``y + MRA*y^2``.
   * - TA_START, TA_AMP, TA_RISE, TA_DECAY
     - off, 2.0, 4, 400
     - Thermal asperity starting at bit TA_START, with exponential rise and
       decay times in bits.
   * - NOISELESS
     - 0
     - 1 removes jitter, DC offset and white noise.

Jitter is a Gaussian shift of every bit boundary, scaled from the energy of the
transition response slope so that random data carries the requested power.
The white noise variance per ADC sample is the requested power times the ADC
samples per bit, so that the bit-rate band holds exactly its share. Each push
draws a new DC offset, which makes the offset constant over a sector when you
push one sector at a time. A seed fixes every random draw.

Results
-------

``make model-selftest`` builds the model with its self-test and checks it
against facts that do not come from the model itself, such as zero syndromes
of encoded sectors, the period of the scrambler and measured noise powers.
Each check prints one line, ``TEST <name> PASS`` or ``TEST <name> FAIL`` with
the reason, and the run ends with one summary line. The test runner collects
the lines as ``model_selftest.<name>``. A run takes about 35 seconds.

The table gives the checks as ``make model-selftest`` ran them on revision
158f40c. The model has since gained five checks: ``float_fe_lorentz_floor``
and ``float_fe_lorentz_wrap`` of the floating-point front end on the
Lorentzian zone, and ``fe_late_primary_1``, ``fe_late_primary_2`` and
``float_fe_late_primary``, which write the primary mark one and two bits late
and expect both front ends to end the sector as no sync by the framing check
of the backup mark. All 241 checks pass in ``make test`` in the ``.ci/run`` of
revision b55e082.

.. list-table::
   :header-rows: 1
   :widths: 45 10 45

   * - Check
     - Checks
     - Result
   * - Sector layout at PPER 0, 3 and 5
     - 5
     - parity and systematic indices as specified
   * - Scrambler period, seeds and round trip
     - 5
     - period 65,535, data restored
   * - Encoded sectors of all five codes, several layouts
     - 33
     - zero syndrome, and a flipped bit is seen
   * - Decoder on the 512-byte and 4 KiB codes: noiseless LLRs, noisy LLRs at
       about 4.7% and 1% channel errors, good and bad edge order, cuts
     - 24
     - noiseless in one iteration and noisy in 8 to 12 and 4 to 5 iterations,
       exact, with identical results for both edge orders
   * - Decoder against a second, layer-wide implementation, including a cut
     - 4
     - identical in 4 of 4 trials
   * - Codebooks A and B
     - 7
     - round trip, invalid words flagged, duplicate codeword refused
   * - Invalid-codeword flag per beat, words at a beat boundary, inside a
       beat and last
     - 5
     - set from the right beat on
   * - Branch table exclusions at y7 and y6, and the bound checker's rules
     - 18
     - the exclusions of the j=2/j=3 rule, and the checker flags exactly the
       forbidden runs
   * - MTR sector at PPER 0, 3 and 5
     - 9
     - zero syndrome, table positions and release as specified
   * - Channel levels, white and jitter noise power at 10 and 16 dB, seeds,
       asperity and ADC words
     - 9
     - noise power within 2% of the requested value
   * - Sector bits (length, marks, precoder)
     - 3
     - as specified
   * - Detector, noiseless PR(12321) with the MTR table, erasures, a priori
       input, noisy against the MTR table at path memory 24 and 64
     - 8
     - exact, no seam conflict and no violation
   * - Detector seams of 40 noisy MTR later passes and a 4 KiB later pass,
       with the end mask and carried windows
     - 2
     - no seam conflict
   * - Detector BER at path memory 24 and 64, MTR format, 300 sectors
     - 1
     - 2.251e-3 and 2.164e-3, 4.1% higher at 24 (target at most 5%), see
       `Path memory`_
   * - Sector replay of a stored sector
     - 4
     - decode, repeat, low-reliability count and cut as specified
   * - Floating-point detector and decoder, noiseless and noisy
     - 5
     - exact, and 99.5% or more of the decisions equal to the fixed-point
       detector's
   * - Front end from the tanh channel to decoded data, clean, backup mark,
       no sync, dropped gate, thermal asperity
     - 14
     - status, beats and decoded data as expected, search start at
       ``q = 3`` with QUAL = 0
   * - Front-end rules of the timing chapter (TA_THR in half steps, baseline
       loop and window, DC bound, LMS gear, ``hb``, loop latency and scaling,
       mark gear)
     - 14
     - each rule as specified
   * - Preamble training of the equalizer decisions
     - 4
     - as specified, with and without a reference
   * - A priori scaling
     - 4
     - unity, floor, saturation and rounding as specified
   * - TUSER status word
     - 2
     - bit fields as specified
   * - Write chain: scrambler, sector stream, precompensation table, and the
       encoder on four codes and both codebooks
     - 56
     - zero syndrome, a flipped bit seen, release and decode of every
       written sector
   * - Total
     - 236
     - 236 passed, 0 failed

The parity pattern added 40 checks, which ``make model-selftest`` passes
together with the others (281 passed, 0 failed). They add about 6 seconds.

.. list-table::
   :header-rows: 1
   :widths: 45 10 45

   * - Check
     - Checks
     - Result
   * - Pattern against its recurrence ``q(n + 15) = q(n) xor q(n + 1)``,
       its first 48 bits, the weight of each parity block (133, 169, 180,
       184, 207, 174, 186, 200) and its place in an interleaved layout
     - 4
     - as specified
   * - Written sectors of the ten write-encoder cases: parity bits against
       ``P xor q`` from the elimination encoder, systematic bits against the
       coded region, and the whole written sector (precoded in every other
       case) taken off the media and decoded
     - 30
     - as specified, and every sector decodes in one iteration to its data
   * - Misframed sectors of ``code_512_nb14`` (PPER 4) and the 4 KiB code
       (PPER 11), read 1 to 8, 383, 384 and 385 bits early and late,
       noiseless and with noise of sigma 3.5 on LLRs of magnitude 12, up to
       15 iterations
     - 6
     - none of the 44 decodes of either code converges. The same sector
       written without the pattern, and decoded by the layer-wide reference
       decoder with the pattern taken out, converges on other data at
       16 and 15 of the 16 offsets within 8 bits for ``code_512_nb14`` and
       at 4 and 2 for the 4 KiB code. Every sector read at its own frame
       decodes.

The rule that a zero APP value satisfies no check row added 24 checks. The layer-wide
reference decoder follows the rule and counts its own unsatisfied rows, which
the decoder must match in the reference trials and in the random decodes that
fail. With the rule, the misframe control without the pattern converges on 14
rather than 15 of the noisy offsets of ``code_512_nb14``, because one of those
decodes ends with zero APP values. The same self-test built with decoders that
decide a zero APP value as a 0 and count parity alone fails 14 checks. Built
with decoders that also keep an iteration from converging when it reads a
zero ``q``, it fails the 4 checks of the erased zero head.

.. list-table::
   :header-rows: 1
   :widths: 45 10 45

   * - Check
     - Checks
     - Result
   * - Wholly erased codewords, and codewords erased after their first 8
       bits with their first 16 coded bits zero, on the 512-byte and 4 KiB
       codes, with a budget of 8 iterations
     - 10
     - not converged after 8 iterations with every row unsatisfied (1,536
       and 3,072), the same in the floating-point decoder and the reference.
       Every row holds at least two erased parity bits, so every message
       stays 0 and every value written is zero. The decisions are all zero with zero syndrome, so a rule on parity
       alone would have released them as good.
   * - Clean codewords of both codes whose 16 zero head bits are erased
     - 4
     - converged in exactly 1 iteration with the written data, although that
       iteration reads the erased values as zero. The head lies in one column
       block, so every row reads at most one erased bit and writes it back
       nonzero with its decision kept. The floating-point decoder agrees.
   * - Clean codewords of both codes with two zero bits erased that one row
       of the first layer reads together and no other row reads
     - 2
     - converged in exactly 2 iterations with the written data in both
       decoders, because that row writes both bits back as zero in the first
       iteration. A rule on parity alone stops after 1.
   * - A burst of 368 erased bits, zeros and ones, inside one column block
       of either code
     - 4
     - converged in exactly 2 iterations with the written data in both
       decoders, because an erased one is read as a 0 and its write-back
       changes the decision in iteration 1
   * - A 512-byte sector on the Lorentzian EEPR4 and tanh PR(12321) zones at
       2.2 Gb/s, first 16 coded bits zero, white noise of 0.3 ADC steps, an
       asperity rising by 200 ADC steps from codeword bit 8 and decaying with a
       time constant of (6,144 + 64) / ln 5 bits, TA_THR 45 and TA_EXT 8 to
       37, replayed with 4 global and 5 local iterations
     - 4
     - all 60 sectors framed with TA set, at least 6,142 (Lorentzian) and
       6,134 (tanh) of 6,144 bits erased, none converges, UNSAT at least
       1,536. The first decode of every Lorentzian sector has zero syndrome
       and would have left good under a rule on parity alone. The tanh
       sectors would not, because bit 9 is detected as a one before the
       erasure begins.

The count of columns outside every check row added 27 checks, and
``make model-selftest`` passes all 332 (332 passed, 0 failed). Each case is
decoded by the decoder, the layer-wide reference and the floating-point
decoder with a budget of 8 iterations. The expected count and decisions come
from the rule, and the reference must also match the decoder's extrinsic
output. The zone of 16 columns breaks the parity-part convention of
``wp_code_check``, so the test builds that code record directly. Built with
decoders and a reference that count rows alone, the self-test fails the 18
checks of the erased cases. Built with all three counting every uncovered
column whether or not it holds a zero, it fails 10 checks, among them every
clean sector.

.. list-table::
   :header-rows: 1
   :widths: 45 10 45

   * - Check
     - Checks
     - Result
   * - ``code_512_nb14`` (PPER 4) and the 512-byte code (PPER 3) with every
       edge of column 0 removed. The code check accepts both, and every
       layer keeps at least 10 edges.
     - 2
     - written sectors have zero syndrome
   * - Clean sectors of both stripped codes, and of ``code_512_nb14`` read
       in a zone of 16 columns at PPER 3 (columns 14 and 15 in no row)
     - 7
     - converged in 1 iteration with the written data. In the zone of 16
       columns the codeword also has zero syndrome in media order.
   * - Every third lane of column 0, or one lane holding a one, erased in the
       stripped codes
     - 8
     - UNSAT 1 and not converged after 1 iteration, the erased bits decided
       0 and every other bit as written
   * - Stripped codes wholly erased
     - 4
     - UNSAT 1,153 and 1,537, every row plus column 0, after 8 iterations
   * - Zone of 16 columns with one lane of column 14 erased, then also 40
       lanes of column 15, then column 15 alone with a zero of column 3
     - 6
     - UNSAT 1, 2 and 1 after 1 iteration, the erased bits of columns 14
       and 15 decided 0. The erased bit of column 3 is restored by its rows.

Path memory
~~~~~~~~~~~

The path-memory comparison of use case 3 detects MTR sectors (codebook A, PPER
4) of PR(12321) samples with white noise of 7 sample units, flat noise
prediction and the MTR table, at path memory 24 and 64 on the same samples.
The bit error rate is near 2e-3. Errors come in bursts, so the comparison
takes the sector as the unit. The cost is the ratio of the two error counts
less one, its standard error is that of a ratio estimate over sectors, and the
bounds are normal bounds on it.

``make model-selftest`` runs 300 sectors and checks the point estimate only.
``make path-memory`` runs 4,000 other sectors (a different seed), a size fixed
before the run from the 300-sector figures so that the upper bound would
fall under 5% with about 90% probability if the cost were near 4%. It checks
both the point estimate and the one-sided 95% upper bound against the target
of 5%.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Run
     - Bits
     - BER at 24
     - BER at 64
     - Cost
     - 95% interval
     - 95% upper bound
   * - ``make model-selftest``, 300 sectors
     - 2,304,000
     - 2.251e-3
     - 2.164e-3
     - 4.1%
     - 1.6% to 6.5%
     - 6.1%
   * - ``make path-memory``, 4,000 sectors
     - 30,720,000
     - 2.365e-3
     - 2.278e-3
     - 3.85%
     - 3.21% to 4.49%
     - 4.39%

The 4,000-sector run meets the target with its upper bound, and its interval
lies inside that of the 300-sector run. The run took 14 minutes on a shared
machine, 6.7 minutes of it on the processor. It was made on revision e9982b9,
before the end mask and carried windows of the model (678d685), and was not
run again. The 300-sector row is of revision 158f40c, and the ``.ci/run`` of
revision b55e082 counted 5,187 and 4,985 errors, a cost of 4.1%.

Front end
~~~~~~~~~

The front-end checks write a 512-byte sector through the noiseless tanh
channel at 2.2 Gb/s and read it through the cycle model with the PR(12321)
target. The read gate rises over the first four bits of the preamble, as the
timing chapter requires. The framer qualifies the preamble on the equalizer's
tone flag and finds the marks by their sample score. With SYNC_TOL = 3 the
primary reference fits the backup mark one bit early, so a corrupted primary
mark was taken at that position. The checks therefore use SYNC_TOL = 2.

An earlier framer rule qualified the preamble on the tentative decisions,
which lock onto the pattern 0101 on the 1100 preamble with PR(12321), because
both give ideal samples of plus and minus 8. With that rule five of these
checks failed.

The gate rule of the zero-phase start is checked in ``tb_timing`` by
``zps_gate_fall``, on the tanh channel at 26 dB with a +0.3% frequency offset
at each of the three zone rates. The bench first reads a sector with the gate
held and takes ``w`` from the model's report, which comes in cycle ``w + 17``.
It then reads the same sector 13 more times, with ``rgate`` dropped so that
its copy delayed by 14 cycles first reads low in one cycle from ``w + 8`` to
``w + 20``. Every trial is compared with the model at every stage. At the
ports the bench also checks that ``ip_zps_valid`` pulses and ``tl_lock``
rises only in the trials where the delayed gate stayed high through
``w + 17``, and that the report then has the cycle, ``F`` and bit of the held
trial. Up to the cycle in which the first trial's ``ip_gate`` falls, the
``ip_*`` output must equal that of the held trial exactly when the delayed
gate stayed high through ``w + 15``, and that of the first trial exactly when
it fell by ``w + 11``.

Fixed-point loss
----------------

``make accuracy`` builds the sweep program and measures how far the bit-true
chain falls behind a floating-point chain of the same structure, from the ADC
to the released data, on three zones: tanh at 2.2 Gb/s with 512-byte and
4 KiB sectors, and the Lorentzian zone with EEPR4 at 2.2 Gb/s with 512-byte
sectors. Every chain runs the same sectors with the same noise, so the
comparison is paired.

The fixed-point chain is the bit-true model: the front-end model (``wp_fe``)
run cycle by cycle on the ADC codes with the read gate, then the detector and
the LDPC decoder. The floating-point chain (``wp_float_front_end``,
``wp_float_det_pass`` and ``wp_float_ldpc_decode``) runs the same algorithms in
double precision with no saturation and no rounding. Its front end has the
mean loop and the decision-directed baseline loop, the zero-phase start from
the same two preamble windows (with ``atan2`` in place of the CORDIC), the NCO
with the windowed-sinc interpolator evaluated at the exact instant, the
Mueller and Muller loop with the zone's gains in their three gears and its
detector output scaled by STEP >> 10, the AGC in
acquisition and tracking, sign-error LMS with the zone's step and its gear,
the tentative tree search and the mark search. Its NCO, interpolator, AGC and
equalizer filter work bit by bit rather than cycle by cycle, so it copies the
pipeline latencies of the bit-true front end in the table below. The
tentative decisions are taken four at a time in the equalizer's output beats
(samples ``4n-2`` to ``4n+1``, once input beat ``n`` is complete), and the
timing loop, the gain tracking, the baseline loop and the LMS run on those
beats. Its ZPS correction lands at bit 66, where the bit-true model lands at
bit 63 on the 2.2 Gb/s zones. Over the acquisition beats both front ends take
their decisions from the preamble pattern with the rotation fitted to samples
``4n-12`` to ``4n+3``, as the equalizer chapter prescribes, and the timing
loop starts on the first beat whose first position lies 12 bits past the first
bit after the jump. At STEP >= 24576 the interpolator and the zero-phase
start use the windowed sinc stretched to half the ADC band, as ``hb`` does in
both paths of the bit-true front end. The baseline loop takes its first error
from samples 200 cycles into the gate and holds a step that would take its
correction further than one ADC step from zero, where every sweep sector
starts. The 4-step bound of the DC correction is not copied, because it is a
fixed-point limit. The loss figures under Measured loss were taken with these
rules.

Earlier revisions of the floating-point front end decided bit by bit and
fitted the rotation of a trained beat to the 16 samples that end two samples
past its first decision. That window lies three samples before the one the
equalizer chapter gives, because the samples past it were not yet computed.
The difference shows only when the zero-phase start jumps by nearly a whole
bit, which happens whenever its phase estimate falls just below zero and
wraps. The trained beats right after the jump then kept the rotation from
before it, their ideal samples stood one bit out of place, and the first
updates of the timing loop, in its acquisition gear, took that as a large
phase error. On the Lorentzian zone with EEPR4 at 2.2 Gb/s, where the
zero-phase start leaves a frequency error of up to about 0.1%, the kick was
enough for the loop to slip a bit some hundreds of bits into the codeword.
The floating-point chain therefore failed 1.0% to 1.3% of the sectors at
every point from 24 to 27 dB, from the ADC codes and from the values before
the ADC alike, where the bit-true chain failed 0.02% to 0.07% (``make
accuracy ACCURACY_ARGS="--workers 6 --budget 8000"`` on the previous
revision).

With the corrected front end a pilot of the Lorentzian zone (``make accuracy
ACCURACY_ARGS="--zone lorentz_2g2_512 --pilot --pilot-sectors 300 --workers
2"``) failed 1 of 300 sectors at 24 dB and none at 26 dB and above in the
floating-point chain from the ADC codes, none from 24 dB on before the ADC,
and none from 24 dB on in the bit-true chain. Its floating-point chain
crosses detector BER 1e-3 at 24.13 dB and the bit-true chain at 22.98 dB,
because the one failed sector at 24 dB is a slip that carries most of the
errors at that point. The same pilot on the previous revision failed 4, 3, 2
and 1 of the 300 sectors at 24, 26, 28 and 30 dB in the floating-point chain
from the ADC codes and crossed detector BER 1e-3 at 30.17 dB, with the
bit-true chain unchanged.

The model self-test (``make model-selftest``) keeps the floor from coming
back. ``float_fe_lorentz_floor`` reads 32 sectors of the Lorentzian zone file
at 2.2 Gb/s through the floating-point chain at 26 dB, with the ADC phase at
2.02 samples and no frequency offset. There the zero-phase start of 31 of
the sectors jumps by more than 0.9 bit, and ``float_fe_lorentz_wrap`` checks
that at least half of them do, because the case tests nothing without the
jump.
The earlier front end failed 7 of the 32 sectors and the corrected one fails
none. The case allows one failure, so that a single slip of the kind the
bit-true chain also shows at this SNR does not fail it. At the earlier front
end's rate of 7 in 32, the chance that it fails at most one of 32 sectors is
below 1%.

The floating-point back end runs three times on each sector: on the
floating-point front end's output from the ADC codes, on its output from the
values before the ADC, and on the bit-true front end's output (the split
chain). The fixed-point loss is the gap between the bit-true chain and the
first of them. The split chain divides that gap between the front end and the
detector and decoder, and the chain before the ADC shows the cost of the 6-bit
ADC, which both chains share.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Channel
     - That of the zone file (``CH_KIND``, ``CH_DENSITY``, ``CH_ADC_SCALE``,
       10% DC offset, 15% of the rest jitter). Every sector draws its ADC
       phase uniformly over one cycle (four samples) and its written bit
       period offset uniformly within +-0.3%.
   * - Front end
     - Every field of the zone file, with TA detection off
   * - Floating-point latencies
     - timing loop 24 cycles, AGC acquisition 6 cycles, AGC tracking 16
       cycles, baseline loop 56 cycles, converted to bits at 4/STEP bits a
       cycle
   * - Sector
     - The zone's code with PPER 0, scrambler on, no block code, no
       precoder, 300 random bits on either side. The gate rises in the cycle
       whose first sample falls in the first four preamble bits.
   * - Detector
     - the zone's target, path memory 32, flat prediction, weight 112 over
       the lowest noise of five calibration sectors of the floating-point
       chain at each point, SDET 8, SDEC 8
   * - Iterations
     - global budget 4, local budget 5
   * - Workers
     - one process per core (``--workers`` to change), each taking the next
       sector as it frees up

The sample sizes are fixed before the main run of each zone by a pilot of 60
sectors a point (16 for 4 KiB) from 18 to 34 dB in 2 dB steps on other seeds.
From the pilot's crossing of each chain and target, the slope of its rate and
the spread of its per-sector event count, the program picks 1 dB points from
one below each crossing to two above it and the sectors each point needs for a
95% interval of +-0.3 dB on the gap (each crossing taking half of the gap's
variance, and the diagnostic chains twice that width). A CPU budget a zone
(``--budget``, 4,000 seconds by default) caps the plan, and when it does the
program prints how much wider the intervals will be. A pilot too small to see
a rate of 1e-2 takes the first point without a failure as the crossing.

The SNR is that of the channel model (see Channel). A sector whose front end
finds no mark counts as failed with half of its bits wrong. The detector BER
is that of the first detector pass. Before the crossing is taken, the rates of
each chain are made non-increasing in SNR by pooling neighbouring points that
violate it, so that a single slip at a high SNR cannot open a second crossing.
The SNR at each target is then interpolated in the logarithm of the rate
between the two points that bracket it, with a point without events taken at
half an event. The 95% interval of every gap comes from 1,000 paired
bootstrap resamples of the sectors of each point. A resample in which a chain
has no crossing counts as an unbounded gap, so such an interval is given as
open. Each zone reports two checks per target: the gap against 0.3 dB, and
whether its interval is within +-0.3 dB. Run ``build/accuracy/wp_accuracy
tests/cases --frozen`` to hold the equalizer taps at the zone's values in
every chain, ``--zone NAME`` for one zone, and ``--pilot`` for the pilot alone.

Causes of failed sectors
~~~~~~~~~~~~~~~~~~~~~~~~

Every front end records, for each codeword sample it delivers, the instant at
which it interpolated the sample, the gain applied to it, the DC and baseline
correction subtracted from it, and the equalizer gains that filtered it. The
sweep compares these with what the channel model wrote. The timing offset of
codeword bit ``i`` is its recovered instant against the instant at which bit
``i`` was written, in bits, and its median over the first 32 bits is the
sector's mark offset. After every run the program prints, beside the rates of
each point, the cause of every failed sector of every chain, taken in this
order:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cause
     - Test
   * - no mark
     - The front end found neither mark.
   * - wrong mark
     - The mark offset is more than half a bit from the chain's usual one,
       which is the median mark offset over all sectors of the run.
   * - slip
     - The timing offset of some codeword bit is more than half a bit from the
       mark offset. The first such bit is printed with the seed.
   * - equalizer
     - The distance of the equalizer gains from their mean over the first 512
       codeword bits exceeds 0.25 of that mean's norm at some bit.
   * - gain
     - The gain leaves its mean over the first 512 codeword bits by more than
       20%.
   * - DC
     - The correction leaves its mean over the first 512 codeword bits by
       more than 6 conditioned sample units (1.5 ADC steps), which the
       baseline loop's window of one ADC step either side of the sector's
       start value cannot reach in a sector that keeps its estimate.
   * - noise
     - None of the above.

The same tests are counted on the decoded sectors, and the upper 1% of each
excursion among decoded sectors is printed with the limits, so that you can
see how often a limit is reached without a failure. The table also gives, for
every chain, the sectors that it fails and the bit-true chain decodes, and the
reverse. The seeds of the slipped sectors and of those that took the wrong
mark are listed, 12 a chain, so that a sector can be run again. Run
``build/accuracy/wp_accuracy tests/cases --zone NAME --points SNR --dump
SEED`` to print the trace of one sector in every chain at every eighth bit.

Substitution chains
~~~~~~~~~~~~~~~~~~~

``--subst LIST`` adds chains that run the bit-true front end with some of its
stages in floating-point form, followed by the bit-true detector and decoder.
Each item of the comma-separated list is a stage or stages joined by ``+``,
``all`` adds one chain for each stage, and ``float`` stands for all eight
stages. The values at the stage boundaries keep the widths of the datapath
chapters (8-bit samples, the 24-bit step correction, the NCO position in
2^-21 ADC samples), so a chain shows what the arithmetic inside its stage
costs.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Floating-point form
   * - ``cond``
     - DC correction subtracted and rounded to nearest instead of floored,
       mean loop step unrounded and unsaturated, MR-asymmetry product
       unrounded
   * - ``zps``
     - Preview angles from ``atan2`` of the same window sums instead of the
       CORDIC, frequency and jump from the unrounded angles
   * - ``interp``
     - Unrounded windowed-sinc weights at the exact NCO fraction instead of
       the 64-phase table of 8-bit coefficients
   * - ``timing``
     - Loop registers in double precision, without the floor of either gain
       shift, rounded to the 24-bit step correction at the NCO
   * - ``gain``
     - Gain register and its updates in double precision, the full gain
       applied instead of its upper 12 bits
   * - ``filter``
     - The full accumulators used as gains instead of ``A[i] >>> 18``, the
       output still rounded to 8 bits
   * - ``lms``
     - The sign of the error taken from the filter output before rounding, so
       that an error below half a step still adapts, and no accumulator clamp
   * - ``base``
     - Baseline error from the filter output before rounding, and the
       correction integrated without rounding

The substitution chains are run at a few points with ``--points LIST
--sectors N``, which skips the pilot and the plan and runs N sectors at each
listed SNR after the usual calibration, on seeds 100,000 apart between the
points (``--seed-base`` sets the first). The pilot and the main run keep
their seeds 1,000 apart, so a main run of more than 1,000 sectors a point
reuses seeds of the neighbouring points. For each chain and target the program prints the crossing, its gap to
the floating-point chain and how much of the bit-true gap it closes, each with
the paired bootstrap interval.

Where the tanh loss comes from
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The substitution chains ran on the tanh zone at 2.2 Gb/s with 512-byte sectors
at 25 to 28 dB, 1,500 sectors a point, with every stage alone and all eight
together (``build/accuracy/wp_accuracy tests/cases --zone tanh_2g2_512
--points 25,26,27,28 --sectors 1500 --subst all,float --workers 3``, 67
minutes on three workers of a shared machine). That run still placed the
seeds of neighbouring points 1,000 apart, as the pilot and the main run do, so
the last 500 sectors of each point had the noise and data of the first 500 of
the next point at 1 dB more. The same command now runs other sectors. Every failed sector of every
chain at every point was a timing slip. In the listed sectors the slip starts
between codeword bits 200 and 920, while the LMS step is still the large one. No sector lost or
misplaced its mark, and none failed on noise with the timing held. At most
two decoded sectors of a chain at a point were flagged by any test. The
table gives the failed sectors.

.. list-table::
   :header-rows: 1
   :widths: 9 7 7 7 7 7 7 7 7 7 7 7 7 8

   * - SNR
     - Fixed
     - Float
     - Before ADC
     - cond
     - zps
     - interp
     - timing
     - gain
     - filter
     - lms
     - base
     - All eight
     - Sectors
   * - 25 dB
     - 34
     - 17
     - 18
     - 34
     - 33
     - 35
     - 36
     - 33
     - 25
     - 31
     - 34
     - 19
     - 1,500
   * - 26 dB
     - 13
     - 4
     - 5
     - 13
     - 14
     - 14
     - 12
     - 10
     - 5
     - 10
     - 13
     - 7
     - 1,500
   * - 27 dB
     - 4
     - 2
     - 2
     - 4
     - 3
     - 3
     - 4
     - 2
     - 4
     - 2
     - 4
     - 4
     - 1,500
   * - 28 dB
     - 1
     - 1
     - 1
     - 1
     - 1
     - 1
     - 3
     - 1
     - 1
     - 1
     - 1
     - 0
     - 1,500

At sector failure rate 1e-2 the bit-true chain crossed at 25.85 dB and the
floating-point chain at 25.09 dB, a gap of 0.76 dB (95% interval 0.36 dB to
open). The equalizer filter closed 0.53 dB of it (0.16 to 1.13 dB), all eight
stages 0.61 dB (0.18 dB to open), the LMS 0.21 dB (0.02 to 0.48 dB) and the
gain 0.19 dB (-0.07 to 0.52 dB). Conditioning, the baseline loop, the ZPS,
the interpolator and the timing loop closed between -0.07 and 0.05 dB. At
25 and 26 dB, 24 sectors failed in the bit-true chain alone against 7 in the
chain with the floating-point filter alone. At detector BER 1e-3 (27.21 dB
against 26.53 dB, a gap of 0.68 dB) every interval is open, because the BER
at these points is carried by the few slipped sectors.

The filter's floating-point form differs from the bit-true one only in the
applied gains: the bit-true equalizer filters with ``W[i] = A[i] >>> 18``,
which truncates. In the chains measured here the accumulators were loaded
at the gate edge with ``A[i] = tap_i * 2^20``, which is exactly on a step of
``W``. The first LMS
update that lowers a tap by any amount, a few hundredths of a step in a
typical beat at the large step, therefore lowers the applied gain by a whole step
(2^-7, about 0.9% of the main tap), while a rise has to accumulate a whole
step before it shows. While the LMS runs at its large step in the first
thousand bits of the gate, the truncation turns the small, symmetric tap
noise of sign-error LMS into one-sided steps of the applied gains with a mean
of half a step down. The timing loop works on the same equalized samples, and
the slips start in that part of the sector. Two bit-true forms that remove the
truncation were measured against the floating-point filter (see the next
table): rounding the applied gains, ``W[i] = (A[i] + 2^17) >>> 18``, and two
more fraction bits, ``W[i] = A[i] >>> 16`` with the output taken as
``(acc + 2^8) >>> 9``. Rounding is the same as loading the accumulators half
a step up at the gate edge, ``A[i] = tap_i * 2^20 + 2^17``, with the
truncation kept, because every later update subtracts the same amount in
both forms, and only the clamp at +-2^27, which the taps never reach, moves
by 2^17. The sweep gave these forms as ``--subst tapround``, ``tapwide`` and
``tapcentre``, and the traces of ``tapround`` and ``tapcentre`` were the same
in every printed value over three sectors run with ``--dump``. The load half
a step up is now the design's own (see below), so ``tapcentre`` adds a chain
equal to the bit-true one, and ``--subst tapstep`` gives the earlier load on
a step. ``tapround`` and ``tapwide`` still load on a step, so they are the
forms of the next table.

The three forms ran against the floating-point filter on new seeds, 1,400
sectors at each of 25, 26 and 27 dB (``build/accuracy/wp_accuracy tests/cases
--zone tanh_2g2_512 --points 25,26,27 --sectors 1400 --seed-base 5000000
--subst filter,tapround,tapwide --workers 3``, 17 minutes on three workers).
Every failure was again a slip.

.. list-table::
   :header-rows: 1
   :widths: 28 12 12 12 12 12 12

   * - Chain
     - Failed at 25 dB
     - 26 dB
     - 27 dB
     - FER 1e-2 at
     - Gap
     - Closes (95% interval)
   * - Bit-true
     - 31
     - 20
     - 3
     - 26.19 dB
     - 0.83 dB
     -
   * - Floating point
     - 19
     - 8
     - 2
     - 25.35 dB
     -
     -
   * - Floating-point filter
     - 21
     - 11
     - 1
     - 25.63 dB
     - 0.27 dB
     - 0.56 dB (0.10 to open)
   * - Rounded gains (``tapround``)
     - 18
     - 12
     - 2
     - 25.62 dB
     - 0.27 dB
     - 0.57 dB (0.08 to open)
   * - Two more gain bits (``tapwide``)
     - 22
     - 10
     - 3
     - 25.57 dB
     - 0.22 dB
     - 0.61 dB (0.14 to open)

Over the three points, 30 sectors failed in the bit-true chain and not with
rounded gains, and 8 the other way round. The bit-true chain's detector BER is
above 1e-3 at all three points (1.1e-3 at 27 dB), so its BER gap is more than
0.24 dB and is not measured here. With rounded gains the chain crosses BER
1e-3 at 26.84 dB against 26.76 dB, a gap of 0.08 dB (0.01 dB to open). The
gaps of the changed chains are within 0.3 dB, but none of their intervals is
closed, so this run does not show that the target is met.

The accumulators loaded half a step up (``tapcentre``, the form that changes
only the load at the gate edge) ran on a third set of seeds, 1,500 sectors at
each of 25, 26 and 27 dB (the same command with ``--seed-base 7000000 --subst
tapcentre --sectors 1500``, 13 minutes). The bit-true chain failed 35, 11 and
4 sectors, the floating-point chain 22, 7 and 3, and the changed chain 19, 10
and 2. At sector failure rate 1e-2 the gap was 0.40 dB for the bit-true chain
(95% interval 0.03 dB to open) and 0.03 dB for the changed chain (-0.25 dB to
open). 26 sectors failed in the bit-true chain alone and 7 in the changed
chain alone. The changed chain crossed detector BER 1e-3 at 26.80 dB against
26.98 dB for the floating-point chain, while the bit-true chain stayed above
1e-3 at 27 dB.

Sector 5000121 at
25 dB is one that slips in the bit-true chain alone (from codeword bit 394)
and holds its timing with rounded gains and in the floating-point chain.

The load half a step up is now the rule of the equalizer chapter (Settings
at the gate edge), in the bit-true model and in ``wp_eq``. It was first left
out because ``tb_timing`` ``pad_run`` then tracked with an error of 0.206 bit
against the 0.2 bit that the timing chapter requires of it (0.166 bit with
the load on a step, both in the order of ``make test``). That figure did not
come from the load or from the zero run. With LMS on, the sampling phase
walked the same way by about 0.2 bit over the noiseless 4 KiB sector, with
either load, and the worst instant was the first tracked bit, compared with
the sector's mean phase. The walk came from the timing loop. Its integral
step truncated, which lowered ``f`` by half an LSB per beat, so the loop
settled with a standing phase error, and the LMS kept moving its taps to
remove it. Over the zero run the loop holds ``f``, which carried the same
bias and moved the phase by another 0.02 to 0.1 bit, and in some draws the
worst instant was the end of the run. The timing chapter now rounds the
integral step (Detector and filter), in the model and in ``wp_timing_loop``.

The next table gives ``pad_run`` and ``lms_drift`` over 40 data draws each,
run one at a time with ``make bench-tb_timing PLUSARGS="+only=pad_run"
SIM_ARGS="+verilator+rand+reset+2 +verilator+seed+N"`` for N from 1 to 40
(and ``+only=lms_drift``). ``make test`` runs the draw of N = 1 after the
earlier cases, which is the one the figures in parentheses give.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Worst tracking error over 40 draws
     - Load on a step, integral step truncated
     - Load half a step up, truncated
     - Load half a step up, rounded
   * - ``pad_run``, mean and worst
     - 0.171, 0.233 bit (0.166)
     - 0.178, 0.213 bit (0.206)
     - 0.090, 0.167 bit (0.081)
   * - ``pad_run``, draws above 0.2 bit
     - 2
     - 4
     - 0
   * - ``lms_drift``, mean and worst
     - 0.157, 0.190 bit (0.150)
     - 0.156, 0.186 bit (0.147)
     - 0.082, 0.111 bit (0.064)

With EQ_FREEZE set (``+only=lms_drift +drift_freeze``, 20 draws, load half a
step up, truncated) ``lms_drift`` gave 0.062 bit on average, so the LMS
carried the walk. The difference between the loads in ``pad_run`` is 0.006
bit on average over the paired draws (standard error 0.0035), which the
truncated integral step turned into a failure in the draw that ``make test``
runs.

``tb_timing`` ``slip_tanh_24db`` reads one 4,224-bit codeword of the bench's
tanh channel at 24 dB (STEP 17873, offset -0.3%, EQ_MU 2), compared with the
model in every cycle. With the accumulators loaded on a step (on a copy of the
design and model) the codeword slipped from about bit 860 and matched the
written bits in 59.2% of the judged samples. With the load half a step up it
keeps its timing (100%). The sector shows that the load can decide a slip. It
does not show that slips are rarer in general. The self-test binary counts
them over the same trial set (``make build-model_selftest``, then
``build/model_selftest/Vmodel_selftest --slip-scan SNR 4000``), and on this
channel and these bench settings the load half a step up lost more codewords
than the load on a step.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - SNR
     - Lost, load half a step up
     - Lost, load on a step
     - Lost with one load alone (half up, on a step)
   * - 23 dB
     - 75 of 4,000
     - 48 of 4,000
     - 47, 20
   * - 24 dB
     - 30 of 4,000
     - 16 of 4,000
     - 22, 8
   * - 25 dB
     - 13 of 4,000
     - 4 of 4,000
     - 9, 0

Both columns use the rounded integral step. This is the opposite of the
accuracy sweep on the tanh zone file, where the chain with the load half a
step up lost fewer sectors (see the table above), and of the earlier scan in
the bit-true model (27 against 35 slips in 1,000 sectors at 24 dB, 105
against 116 at 22 dB). The bench's settings are not a tuned zone, but the
difference is not explained. On the zone file with both changes in place the
sweep again finds the load half a step up better: on 3,000 sectors at each of
24, 25, 26 and 27 dB the bit-true chain failed 100, 45, 18 and 6 sectors and
the chain with the load on a step 126, 70, 26 and 13 (``make accuracy
ACCURACY_ARGS="--workers 5 --zone tanh_2g2_512 --points 24,25,26,27 --sectors
3000 --seed-base 8000000 --subst tapstep"``, revision 297c843, whose model is
this revision's).

Measured loss
~~~~~~~~~~~~~

The figures below were measured on revision 42fce73, whose model is this
revision's, with the load half a step up and the rounded integral step. Each
run used five workers on a machine shared with other builds. Every failed
sector of every chain at every point of the tanh and Lorentzian runs was a
timing slip. No chain lost a mark, and the split chain failed the same
sectors as the bit-true chain, so the whole gap is in the front end.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 12 22 22

   * - Zone
     - Target
     - Bit-true
     - Floating point
     - Gap (95% interval)
     - Run
   * - tanh 2.2 Gb/s, 512 bytes
     - FER 1e-2
     - 25.53 dB
     - 25.40 dB
     - 0.13 dB (-0.02 to 0.29)
     - main run, 6,377 sectors at each of 24 to 27 dB
   * - tanh 2.2 Gb/s, 512 bytes
     - BER 1e-3
     - 26.90 dB
     - 26.64 dB
     - 0.25 dB (0.06 to 0.47)
     - points run, 10,000 sectors at each of 26 to 29 dB
   * - Lorentzian EEPR4 2.2 Gb/s, 512 bytes
     - FER 1e-2
     - 22.71 dB
     - 23.29 dB
     - -0.58 dB (-0.89 to -0.24)
     - points run, 5,000 sectors at each of 21 to 27 dB
   * - Lorentzian EEPR4 2.2 Gb/s, 512 bytes
     - BER 1e-3
     - 24.43 dB
     - 24.96 dB
     - -0.54 dB (-1.21 to -0.16)
     - same run
   * - tanh 2.2 Gb/s, 4 KiB
     - FER 1e-2
     - 25.60 dB
     - 25.30 dB
     - 0.30 dB (0.08 to open)
     - main run, 3,075 sectors at each of 25 to 28 dB
   * - tanh 2.2 Gb/s, 4 KiB
     - BER 1e-3
     - 27.34 dB
     - 27.18 dB
     - 0.17 dB (0.03 to 0.74, open)
     - same run

The main run of the tanh zone with 512-byte sectors is ``make accuracy
ACCURACY_ARGS="--workers 5 --budget 12000 --zone tanh_2g2_512 --subst
tapstep"`` (13.5 minutes). Its pilot planned 6,377 sectors at each of 24 to
27 dB (5,258 CPU seconds, within the budget). The bit-true chain failed 224,
104, 41 and 10 sectors there, the floating-point chain 226, 95, 35 and 6, and
the chain with the load on a step 275, 140, 63 and 16. Its detector BER crossing came out at 26.85 dB against 26.61 dB,
a gap of 0.25 dB, with an interval open above, because the plan's top point
lay just past the bit-true crossing. The points run on new seeds
(``--workers 5 --zone tanh_2g2_512 --points 26,27,28,29 --sectors 10000
--seed-base 11000000``, 18 minutes) closes that interval and gives the BER
row. The 6-bit ADC costs 0.33 dB (0.17 to 0.54) at FER 1e-2 and 0.22 dB (0.04
to 0.45) at BER 1e-3 on this zone. The chain with the load on a step
(``tapstep``) crosses FER 1e-2 at 25.98 dB, 0.59 dB (0.36 to 0.79) after the
floating-point chain, so the load half a step up closes 0.46 dB (0.23 to
0.65) of the loss. Both tanh gaps are below 0.3 dB. The FER interval lies
within it, and the BER interval reaches 0.47 dB, so that target is met on the
estimate but not shown at 95%.

The Lorentzian zone ran as ``make accuracy ACCURACY_ARGS="--workers 5 --zone
lorentz_2g2_512 --points 21,22,23,24,25,26,27 --sectors 5000 --seed-base
9000000"`` (28 minutes), because its pilot's plan ended at 25 dB and did not
bracket detector BER 1e-3. Here the bit-true chain is better than the
floating-point chain by more than 0.3 dB at both targets. From 23 to 27 dB it
failed 35, 24, 4, 2 and 0 sectors of 5,000, against 61, 31, 11, 6 and 2 in
the floating-point chain from the ADC codes and 53, 31, 6, 3 and 2 before the
ADC, all slips. The floating-point front end therefore still slips more often
than the bit-true one on this zone, though far less than before its
correction, and it is no tight bound there. The sweep's checks fail a gap
beyond 0.3 dB either way, so both gap checks of this zone fail. The same run
on the earlier front-end rules (revision 4ca5dbf, plan from its pilot, 21 to
25 dB) gave a FER gap of -0.01 dB (-0.24 to 0.23), so the two changes moved
the bit-true chain ahead of the reference.

The 4 KiB tanh zone ran as ``make accuracy ACCURACY_ARGS="--workers 5
--budget 15000 --zone tanh_2g2_4k"`` (37 minutes of main run). Its plan
needed 23,690 CPU seconds, so the budget kept 63% of the sectors (100 at
24 dB and 3,075 at each of 25 to 28 dB) and widened each interval about 1.26
times. Both gaps are within 0.3 dB on the estimate, but neither interval
closes above, because the plan's top point lies close to the crossings. On
this zone the bit-true chain and the floating-point chain slip in about the
same number of sectors (49 and 41 at 25 dB, 16 and 16 at 26 dB, 7 and 7 at
27 dB), and the difference is sectors in which the bit-true front end finds
no mark: 10, 4, 3 and 1 at 25 to 28 dB against none in the floating-point
chain. No 512-byte sector of either zone lost its mark, and why the 4 KiB
sectors do was not investigated. The gain test of the cause table flags
nearly every decoded 4 KiB sector in every chain alike, because over a 4 KiB
codeword the gain leaves its mean over the first 512 bits by more than 20%.
That limit suits the 512-byte sectors only, and those flags are no failure.

Branch-table checker
--------------------

Use case 3 needs evidence that the detector never emits a bit sequence that
the loaded branch-enable table forbids. The checker ``wp_mtr_bound_chk`` in
``dv/assert`` gives it at the top level. It is bound to the detector array
(``wp_det``) and only samples the array's ports: the table bus, the job
handshake with the job's binding, cancels, done reports and the LLR writes on
``dwr_*``. It has no expected values of its own, so it also runs in tests
that are not compared with the model.

The array's output is an LLR, not a decision, so the checker reads
decisions only where the detector chapter makes them visible. In a first
pass (``job_first``) the a priori term is zero, the output is
``sat6((P x SDET) >>> 5)`` with ``P = r`` for label 0 and ``P = -r`` for
label 1, and the rounding toward minus infinity keeps the sign. The checker
therefore applies the following rule.

* A first pass of a job bound with BT_EN = 1 is checked when it reports done.
  Later passes are checked on their decisions instead (see below), because
  their output is extrinsic and its sign is not the decision.
* A negative LLR decides label 1 and a positive LLR label 0. A zero LLR
  leaves the label open, because it comes from an erased sample, from a
  label 0 whose reliability is below 32 / SDET, or from a reliability of
  zero.
* The table is the checker's copy of the branch-table writes on the table
  bus. Bank, BT_LEN, CODED, layout (NB, MB, PPER), PRE_EN and START come from
  the binding of the job when it is accepted.
* The checker walks the codeword in media order from state START and keeps
  the set of states that an NRZ sequence can reach on enabled branches while
  its labels equal every decided label. The label of a branch is ``x(k)``,
  or ``x(k) xor x(k-1)`` with PRE_EN = 1. A step is constrained exactly where
  the detector chapter constrains it (bits ``k-4`` to ``k`` all coded), at
  position ``s(k) mod BT_LEN``, and every other step has all 32 branches
  enabled.
* If the set becomes empty at bit ``k``, no sequence with the decided labels
  up to ``k`` obeys the table. The checker reports a violation there with
  the labels before it, restarts from the states that the label alone allows
  and carries on.
* A job that reports done with an LLR still unwritten is an error. A job that
  is cancelled, flushed or reset is dropped without a check.

Where every label is decided the check is exact. An open label can hide a
forbidden branch, because the checker fails only if no value of the open
labels gives an allowed sequence, so every MTR test prints the share of
decided labels next to the result.

To show that the checker can fail, a test can give it a reference table of
its own for a bank, used in place of the copy from the table bus, and switch
it to counting violations instead of raising errors. ``mtr_checker_catch``
in the test plan uses this with a table that the loaded data breaks. With
``+mtr_chk_trace`` the checker also prints every job it sees accepted and
done, and the first word of each window an engine writes, which places a
report of another detector checker in its job and window.

The results below were measured with the MTR format tests of the test plan,
each run on its own (``+test=NAME``, seed 1). A decided LLR is a nonzero one.

.. list-table::
   :header-rows: 1
   :widths: 40 12 16 18 14

   * - Run
     - First passes
     - Constrained steps
     - Decided and zero LLRs
     - Violations
   * - ``mtr_clean``
     - 4
     - 21,816
     - 30,710 and 10
     - 0
   * - ``mtr_noisy`` (21 dB)
     - 6
     - 32,688
     - 45,950 and 130
     - 0
   * - ``mtr_noisy_25db``
     - 6
     - 32,688
     - 46,021 and 59
     - 0
   * - ``long_mtr_noisy`` (22 dB)
     - 24
     - 130,656
     - 183,568 and 752
     - 0
   * - ``mtr_checker_catch``, codebook A against the narrower reference
       table
     - 2
     - 10,896
     - not counted
     - 94 expected, in both passes
   * - ``mtr_checker_catch``, codebook B against the narrower reference
       table
     - 2
     - 10,896
     - 15,358 and 2
     - 0
   * - ``mtr_checker_catch``, codebook A against the loaded table
     - 2
     - 10,896
     - 15,359 and 1
     - 0

The ``long_mtr_noisy`` row was measured with ``make test-long`` on revision
430afb9, and the other rows on revision ac44b41 of the detector's own branch,
before the merge of the front-end rules and the picker change. Both have the
end mask and carried windows of the detector chapter in place.

Decision check of every pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LLRs of a later pass are extrinsic, so their signs are not decisions. The
decision check therefore takes the decisions where the engines form them. The
engine checker ``wp_sova_chk`` samples each engine's path-memory output
(``pm_out_valid`` and ``pm_out_bit`` with the output position) and hands every
emitted output bit, with the slot of the window, to a small C store
(``dv/assert/wp_det_path.c``). It only observes, and it drives nothing. The
store is C because the engine is verilated into a library of its own and
shares no package with the bench.

``wp_mtr_bound_chk`` clears the slot's store when a job is accepted and
checks the store when the job reports done, for first and later passes alike:

* Every bit of the codeword must have been decided exactly once. A bit left
  undecided, decided twice or placed outside the codeword is an error.
* With BT_EN = 1 the decisions, joined across every window seam and started
  from START, are walked in media order, and each constrained step must take
  an enabled branch of the job's table. This is exact, because every
  decision is known.
* In a first pass the label of each decision must agree with the sign of its
  written LLR (a negative LLR needs label 1, a positive one label 0). This
  ties the sampled decisions to the array's output, so a wrong position or
  slot in the sampling shows up as an error.

A job that is cancelled, flushed or reset is dropped as before. Jobs with
BT_EN = 0 get the first and third checks only. ``mtr_checker_catch`` also
requires the decision check to fail every codebook A pass against the
narrower reference table, which shows that it can fail. Each MTR test prints
the decision totals beside those of the label walk.

Later passes are where the detector reported seam conflicts on the revision
before the end mask and carried windows of the detector chapter. In
``mtr_noisy_25db``, and in ``mtr_noisy`` run with ``+mtr_snr=28``, one window
of a second pass of a sector that did not converge found the seam state of
the next window invalid. Each state keeps a single survivor, and the survivor
into the seam state can disagree with bits already emitted, so reachability
alone did not prevent the conflict. No first pass of the MTR tests raised a
conflict. With the end mask both runs pass with the seam checkers on.

The decision check gave the totals below, each test run on its own
(``+test=NAME``, seed 1). No bound assertion fired in any of them,
``a_seam`` and ``a_no_conflict`` included.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run
     - Passes (later)
     - Decisions
     - Violations
   * - ``mtr_clean``
     - 4 (0)
     - 30,720
     - 0
   * - ``mtr_noisy`` (21 dB)
     - 15 (9)
     - 115,200
     - 0
   * - ``mtr_noisy_25db``
     - 13 (7)
     - 99,840
     - 0
   * - ``long_mtr_noisy_25db_seeds``, each of the eight seeds
     - 13 (7)
     - 99,840
     - 0
   * - ``long_mtr_noisy`` (22 dB)
     - 42 (18)
     - 322,560
     - 0
   * - ``long_mtr_seams`` (21 dB)
     - 42 (18)
     - 322,560
     - 0
   * - ``long_eepr4_seams`` (26 dB, 150 flips, every branch enabled)
     - 20 (12)
     - 737,280
     - 0
   * - ``mtr_checker_catch``, codebook A against the narrower reference
       table
     - 2 (0)
     - not counted
     - 94 expected, in both passes

The rows of the long runs were measured with ``make test-long`` on revision
430afb9, and the other rows on revision ac44b41 of the detector's own branch,
before the merge of the front-end rules and the picker change.

Every expected violation in ``mtr_checker_catch`` lies at position 0 (y7)
and ends the labels in ``0111``, the run of three transitions ``x1 x0 y7``
that only codebook A writes. The checker also ran, with no violation, in
``mtr_invalid`` and ``write_mtr``, whose totals are not printed.

Write and read order assertions
-------------------------------

The write and read order of the sector buffer (scheduler chapter, Write and
read order) is checked where the units meet. On the detector side the
detector array, the buffer and the scheduler carry the assertions listed
there. On the decoder side two checkers read unit ports only, so they stay
bound when a unit is replaced by its netlist:

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Checker
     - Benches
     - Fails when
   * - ``wp_ldpc_dec_order_chk``, bound to ``wp_ldpc_dec``
     - ``tb_top``, ``tb_ldpc``
     - a block is offered outside its decode or for another slot or store, the
       blocks are not taken in media order from 0, or ``dec_done_valid`` comes
       while a block of its slot or store is offered or not yet written, or
       before NB blocks were taken on each port
   * - ``wp_sbuf_order_chk``, bound to ``wp_sbuf``
     - ``tb_top``
     - a read is taken within the write latency of a write of its column
       block, or a write is taken while a read of its block is open (engine
       reads and ``dext``, release reads and ``ddec``, decoder loads and
       engine writes), or a release read returns another word than the
       decision word last written before it was taken

The scheduler's share for the decision stores, ``a_rel_after_dec`` and
``a_dec_after_rel``, is in its bound checker and is proved in the formal store
task (formal chapter, Properties).

Deliberate test faults
~~~~~~~~~~~~~~~~~~~~~~

Each fault below was planted in a copy of the tree, never in the product.
Because the checkers are written from the specification and the port lists,
the faults sit at the decoder's ports. The copy renames the decoder module
and wraps it in a queue that takes each ``dext`` and ``ddec`` block from the
unchanged decoder and offers it to the buffer later. ``dec_done_valid`` keeps
its own timing, so the decoder reports done before its last writes reach the
buffer.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Fault
     - Run
     - Result
   * - Every block reaches the buffer one cycle late, so ``dec_done_valid``
       comes in the cycle of the last transfer (done one cycle early)
     - ``tb_ldpc``, all cases
     - All 15 cases fail. The first failure, in ``noiseless``, is
       ``a_done_ext_written``, ``a_done_ddec_written`` and
       ``a_done_all_blocks`` at the report of a 4 KiB decode with 95 of 96
       blocks taken. Over the run these fire 60, 60 and 59 times, and the
       late blocks then fail ``a_dext_in_decode``, ``a_ddec_in_decode`` and
       the media-order assertions. The bench's own block count fails too.
   * - The same fault
     - ``tb_top`` ``clean_2g2_512``
     - Fails. ``a_done_ext_written``, ``a_done_ddec_written`` and
       ``a_done_all_blocks`` fire at both decodes (15 of 16 blocks taken at
       the report). The bench also counts 15 decision blocks and finds a
       packet reported good with a non-zero syndrome.
   * - Every block reaches the buffer eight cycles late
     - ``tb_ldpc``, all cases
     - All 15 cases fail, first on ``a_done_all_blocks`` (91 of 96 blocks
       taken at the report) and then on ``a_dext_in_decode`` and
       ``a_ddec_in_decode`` for the blocks offered after it.
       ``a_done_ext_written`` and ``a_done_ddec_written`` fire 52 and 45
       times.
   * - The blocks reach the buffer one every eight cycles, so the last ones
       land long after the report
     - ``tb_top`` ``clean_2g2_512``
     - Fails on ``a_done_all_blocks`` (2 of 16 blocks taken at the report),
       ``a_dext_in_decode`` and ``a_ddec_in_decode``, and on the existing
       store-level ``a_ddec_apart``. ``wp_sbuf_order_chk`` stays silent. The
       late decision writes stay ahead of the release's reads, so no read
       meets a write of its own block and every release read returns the
       word already written.
   * - The blocks reach the buffer one every 32 cycles
     - ``tb_top`` ``clean_2g2_512``
     - Fails. Beside the decoder checker and ``a_ddec_apart``,
       ``wp_sbuf_order_chk`` fires at both packets. A release read of word 11
       is taken in the cycle in which the buffer takes block 1
       (``a_rrd_after_ddec``, ``a_ddec_after_rrd``), and four cycles later it
       returns another word than the one written before it was taken
       (``a_rrd_data``). At one block every 16 or 64 cycles the release never
       meets a write of its own block in this test, and the buffer checker
       stays silent.
   * - The blocks reach the buffer one every 16, 32 or 64 cycles
     - ``tb_top`` ``noisy_512``
     - Fails at every rate. The next detector pass of a slot reads extrinsic
       words while the late blocks arrive. ``a_dext_after_drd`` fires at all
       three rates (4, 4 and 5 times) and ``a_drd_after_dext`` at 32 and 64
       (4 and 6 times). At 32 the release assertions fire as well.

The rate of the last rows was set by a plusarg of the fault wrapper, so that
one build of the copy served all six runs. No fault was planted on the
detector side for ``a_dld_after_dwr_word`` and ``a_dwr_after_dld``, so those
two have not been shown to fail. On the unmodified design ``tb_ldpc`` passes
all 15 cases and the ``tb_top`` CI set all 30 tests with both checkers bound
and no assertion failing (the ``tb_top`` part of ``make test``, run alone
with three jobs on a shared machine in 1,221 s, build included).

Assertions across a reset
-------------------------

Every bound checker is disabled while ``rst_n`` is low, and a property that
looks forward (``|=>`` or ``##N``) is abandoned when ``rst_n`` falls before its
last cycle. Because ``rst_n`` has no minimum length, a reset can last a single
cycle. A property that compares a signal with its value in an earlier cycle
(``$past``, ``$rose``, ``$fell`` or a history register of the checker) would
then compare a value from before the reset with one from after it. A register
of the design that has no reset does the same, because in the first cycle
after a one-cycle reset it still holds what was formed in the reset cycle
(the bank write enables in ``a_we_enabled`` of ``wp_sbuf_chk``). Every such
property is therefore evaluated only when ``rst_n`` was high in each cycle it
looks back over, or its history register is cleared by reset. If you add a
property of this kind, guard it in one of the ways below.

The checkers guard these properties in three ways. Most add ``$past(rst_n)``
terms to the antecedent (for example ``a_latency`` of ``wp_agc_chk`` and
``a_gate_low`` of ``wp_interp_chk``). ``wp_cond_chk`` and ``wp_eq_chk`` count
the cycles since reset. The load properties of ``wp_sbuf_chk``
(``a_dld_latency``, ``a_dld_cause``) follow each load in a history register
that reset and ``dp_flush`` both clear, so they also hold the buffer to the
flush rule of the scheduler chapter (Sector buffer).

What the model does not cover
-----------------------------

* The scheduler is not modelled. A sector's iteration counts come from its
  TUSER, and the testbench checks separately that a cut happened only under
  buffer pressure.
* The C model has no cycle-level decoder. For the interlock stall metrics
  (MET_STALL_LAST and MET_STALL_TOTAL) the top-level bench computes the stalls
  of a decode itself, edge by edge from the loaded edge list, with the
  scoreboard, layer-end and iteration-decision rules and the count of
  ``dec_done_stalls`` given in the LDPC chapter. Layers of more than 54 edges,
  where the buffer-full rule applies, are not computed, and neither is a decode
  that was cut, flushed or ended by an edge-list error. ``metrics_stalls``
  compares lone sectors only. It also takes a snapshot every 300 cycles while
  one sector runs several decodes, and checks that every interval holds whole
  decodes and that together they hold the sector's stalls. Elsewhere the two
  stall metrics are checked against each other.
* MET_LOWREL has no expected value for a sector that was cut or retried,
  because cancelled windows and the passes before a retry are not replayed.
  ``metrics_lowrel_globals`` compares it on lone sectors of up to six global
  iterations, which no cut can reach.
* Of the counter events, only the front-end done reports happen in a cycle
  that the bench knows from the model, so the snapshot rule for an event in
  the cycle of the copy is tested on them (``metrics_snapshot_edge``). A packet
  is handed to the release in a cycle that the ports do not show. For those
  counters the bench checks that two neighbouring intervals together hold
  every packet once.
* The loss sweep runs one zone (tanh, 2.2 Gb/s) and 512-byte sectors only.
* The write path is modelled up to the PHY stream of NRZ bits and
  precompensation codes. The rate FIFO and the write faults are not modelled,
  and the testbench checks them from the specification.
* The write model encodes with whole codes only. For an edge list shorter
  than MB layers the testbench checks every bit outside the parity blocks
  against the model and checks that the parity is the same over two different
  sets of stale entries, instead of predicting it.
* Where the specification leaves a choice open, the model takes the reading
  below. Each is a question for the owner of the chapter.

  - The oldest bit of a detector survivor takes its label from one more
    stored bit of the same path.
  - ``tl_lock`` rises in the cycle after ``ip_zps_valid``, and ``tl_adj``
    keeps its value until the first filter update. A beat with an erased
    sample sets ``tl_adj`` to the integrator value. Gate edges also drop
    loop updates still in flight.
  - The main NCO samples ``tl_adj`` and ``tl_lock`` two cycles before the
    cycle that handles its instants, as the single-path design did.
    ``K[n_F]`` is the main bit counter at the start of cycle ``n_F``, and
    ``ip_zps_bit = K[w + 16]`` is the counter at the start of cycle
    ``w + 16``, the first instant after the jump.
  - ``ip_gate`` follows the latency table, ``rgate`` delayed by 45 cycles.
    The packer paragraph still gives ``cnd_gate`` delayed by 8 cycles.
  - An erased sample in preview beats 1 to 8 zeroes the ZPS result, as the
    text says, although window B now covers beats 17 to 24.
  - A no-sync end is decided with the beat that holds position ``p + 2``,
    and its done pulse leaves 7 cycles after that beat.
  - The invalid-codeword flag of a beat covers every block codeword whose
    first data bit is in that beat or an earlier one.
  - Every front-end stage holds zero settings until its first gate edge
    after reset.
  - A layer with a single edge uses 31 for ``min2``.
  - The gap between the primary and the backup mark is written as zeros, and
    the postamble repeats the preamble pattern.

Zone settings for the test channels
-----------------------------------

The zone files in ``tests/cases/zones`` hold the settings that firmware would
program for each test channel of the requirements. There is one file for each
channel, rate and sector size, named ``<channel>_<rate in Mb/s>_<size>.zone``,
for example ``tanh_2200_4k.zone``. The tanh channel at normalized density 1.5
uses the PR(12321) target and the Lorentzian channel at density 2.5 uses
EEPR4. Both run at 0.9, 1.5 and 2.2 Gb/s. The 512-byte zones name the
16-block code in edge bank 0 and the 4 KiB zones the 96-block code in edge
bank 1, so one bench can change between them without reloading a table.

The files are written by ``dv/gen/gen_zones.c``. You build and run it from the
repository root:

.. code-block:: text

   cc -O2 -std=c11 -Idv/model -o build/zones/gen_zones dv/gen/gen_zones.c \
      dv/gen/wp_zone.c dv/model/wp_c*.c dv/model/wp_det.c dv/model/wp_fe.c \
      dv/model/wp_ldpc.c dv/model/wp_mtr.c dv/model/wp_replay.c -lm
   build/zones/gen_zones tests/cases/zones
   build/zones/gen_zones --check tests/cases/zones/*.zone

File format
~~~~~~~~~~~

Each line holds a name and a value, and ``#`` starts a comment. Register
fields carry the field names of the register map (``AGC_TGT``, ``SYNC_TOL``),
with the indexed fields written as ``TARGET_G0`` to ``TARGET_G4``,
``EQ_TAP0`` to ``EQ_TAP9`` and ``DDNP0_PRED`` to ``DDNP7_BIAS``. Every
register field must be present. Lines starting with ``CH_`` describe the
channel the zone was tuned for, which the bench needs to generate matching
samples.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Line
     - Meaning
   * - ``CH_KIND``
     - ``tanh`` or ``lorentz``
   * - ``CH_DENSITY``, ``CH_RATE``
     - Normalized density and bit rate in Gb/s
   * - ``CH_ADC_SCALE``
     - ADC steps per unit of channel amplitude (the analog gain)
   * - ``CH_SNR_DB``, ``CH_DC_FRAC``, ``CH_JITTER_FRAC``
     - Reference noise the DDNP sets were estimated at
   * - ``CH_GATE_LEAD``
     - Bits between the read-gate rising edge and the first preamble bit

Loading a zone in a bench
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gen/wp_zone.c`` reads a zone file. Add it to the bench file list and
import its entries over DPI-C. They take strings, ints and int arrays only.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Entry
     - Use
   * - ``wp_zone_open(path)``
     - Reads and checks a file, returns a handle or -1
   * - ``wp_zone_field(h, name)``
     - Value of one register field
   * - ``wp_zone_channel(h, name)``
     - Value of one ``CH_`` line (``CH_KIND`` gives 0 for tanh, 1 for
       Lorentzian)
   * - ``wp_zone_reg(h, offset)``
     - Register word of the zone set at an offset from 0x00 to 0x6C, built
       with the field macros of the register header
   * - ``wp_zone_fe_cfg(h, cfg)``, ``wp_zone_det_cfg(h, first, table, cfg)``
     - Front-end and detector settings arrays of the reference model
   * - ``wp_zone_close(h)``
     - Releases the handle

You program a zone by writing ``wp_zone_reg(h, offset)`` to every shadow
register and committing. Open the channel track with the ``CH_`` values and
an ADC ratio of 2.4 / ``CH_RATE``, and raise the read gate ``CH_GATE_LEAD``
bits before the first preamble bit.

How the settings are derived
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generator works from the documented channel responses (the tanh
transition with T50/T equal to the density, and the Lorentzian pulse with
PW50/T equal to the density), sampled at the bit centres.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Setting
     - Rule
   * - STEP
     - 2.4 / rate times 2^14.
   * - ADC scale, TA_THR
     - The largest normal cycle mean, the largest noiseless level plus three
       deviations of the reference noise on a four-sample mean, lies near 26
       ADC steps, as the conditioning section of the timing chapter
       recommends. TA_THR, in half ADC steps, sits 15% above that mean (58 to
       60). TA_EXT is 32 samples.
   * - BLC_SHIFT
     - The baseline loop gain per beat nearest 2^-8 and below 2^-7, from the
       target's DC gain over four times the ADC scale (4 on every tanh zone).
       Zero on the EEPR4 zones, whose target has no DC response.
   * - EQ_GEAR, EQ_GLEN
     - 2 and 8, so the LMS step falls to a quarter after 256 gated beats.
   * - MRK_LEN
     - 0 on every zone, as the timing chapter recommends with its gains.
   * - AGC_TGT
     - Preamble RMS at the bit centres at unit AGC gain. The ADC scale is
       trimmed so that it is a whole number, because the gain after reset is
       one and the acquisition loop is too slow on a weak preamble tone to
       correct a large error.
   * - AGC_SHIFT
     - Tracking gain near 1/32 per beat at unit gain. ACQ_LEN is PRE_LEN
       minus 16, as the timing chapter recommends.
   * - EQ_TAP0..9
     - Least-squares fit of channel times taps to the target for random data,
       with the best cursor delay, at the conditioned amplitude of four times
       the ADC scale. The target is scaled as the equalizer chapter
       prescribes.
   * - EQ_MU
     - A sign-error step of about 1/16 tap unit per beat for the mean input.
   * - KP, KI
     - The timing chapter's recommended gains, which count in bits at every
       rate because the detector output is scaled by STEP >> 10: KP_ACQ 5 and
       KI_ACQ 9 on every zone, KP_TRK 5 and KI_TRK 8 with PR(12321), and
       KP_TRK 6 and KI_TRK 12 with EEPR4. Where the noiseless sector of
       either size does not decode exactly with them, the generator weakens
       KP_TRK a step at a time, at most twice. On the Lorentzian zone at
       2.2 Gb/s the 4 KiB noiseless sector failed to converge with KP_TRK 5
       and 6 (KI_TRK 11 to 14) and decodes with 7, so that zone has KP_TRK 7.
       With ``--tune`` the generator
       instead picks the tracking gains in the model from KP_TRK within one
       step of KP_ACQ and KI_TRK from KP_TRK + 1 to KP_TRK + 9. A pair
       qualifies when the noiseless sector of both sizes syncs and decodes
       exactly with it, and when its 200 calibration trials at 26 dB (whole
       512-byte codewords, drawn apart from the checked trials) hold the
       timing over the whole codeword within two binomial deviations of the
       best pair. The pick keeps the proportional gain of the best pair and
       takes the middle of the qualifying integral gains next to it, rounded
       toward the weaker gain. The zone files were written without
       ``--tune``. The generator designs at most ``JOBS`` zone pairs at once
       (2 if unset), each in a process of its own.
   * - DDNP sets
     - First-order predictor, weight 128/sigma and bias 8 ln(sigma) about the
       mean, estimated per pattern from 409,600 equalized bits of the noisy
       channel at the reference SNR of 20 dB.
   * - DC_SHIFT
     - Off for tanh, because the perpendicular signal carries DC. Six
       (256 cycles) for Lorentzian.
   * - Marks, SYNC_TOL
     - The pair with the largest distance to every period-4 stream, to the
       preamble running into the mark and to the other mark at BAK_OFF = 32.
       The best pair is 0x06B9 and 0x06C2. SYNC_TOL is the largest
       tolerance below eight times the smallest squared distance, as a
       fraction of the reference energy, from a mark's reference to any other
       noiseless position more than two positions away, over both targets,
       which gives 3.
   * - SYNC_WIN
     - From qualification to the end of the primary mark, plus 8.
   * - LEAD
     - Two local iterations (the current one and the syndrome pass), the
       final pass and 64 cycles, in bits at the zone rate.
   * - Detector
     - PMEM 32, SDET 8, SDEC 8, GBUD 4, LBUD 5.

Results in the model
~~~~~~~~~~~~~~~~~~~~

``gen_zones --check`` runs each zone through the front-end model. A noiseless
sector must sync on the primary mark and decode exactly through detector,
decoder and release. For each 512-byte zone it then writes 1,000 sectors of
random data through the zone's code, with a random ADC phase and a frequency
offset drawn from -0.3% to +0.3% on a 128-bit preamble, and gives three
figures. A trial finds the mark at the first opportunity if codeword bits 8 to
39 line up with the written ones. It holds the timing over the first block if
every 32-bit window up to bit 375 also lines up, and over the codeword if every
window up to the last bit does. A window in which another offset fits no
better, such as one inside the zero pad, counts as lined up. Every miss and
slip is printed. The 4 KiB zones skip the trials, because the search does not
depend on the sector size. ``--snr`` replaces the zone's reference noise in
the trials.

Each trial starts from a front end in its reset state unless you give
``--carry``, which keeps one front end from trial to trial as the core does
between read gates. Only the carried form sees state that is held across
gates, such as the DC estimate of the conditioning stage. With ``--carry
--trials 300`` at 20 dB the mark was found at the first opportunity in 296
trials (98.7%) on ``tanh_0900_512``, 299 (99.7%) on ``tanh_2200_512`` and
300 on ``lorentz_2200_512``, and the timing held over the whole codeword in
153, 127 and 255 of them. Before the baseline loop waited 256 cycles into
each gate and kept to its window, the carried trials on the tanh zones found
only 85 and 269 marks, because the loop walked the DC estimate away over the
short trial gates.

The SNR is that of the channel model, 10 log10 of 1 over the total noise power
(DC offset, jitter and white noise together) with the tanh saturation level or
the Lorentzian pulse peak as 1. The requirements give no noise level for the
sync statistic, so the table gives it at the zone files' reference noise of
20 dB, from ``gen_zones --check --trials 300`` on the zone files of this
revision. The 28 dB trials of earlier revisions were not run again.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 24

   * - Zone
     - KP_TRK, KI_TRK
     - Mark at 20 dB
     - Held over the codeword at 20 dB (first block)
   * - tanh 0.9 Gb/s
     - 5, 8
     - 98.0%
     - 50.3% (76.3%)
   * - tanh 1.5 Gb/s
     - 5, 8
     - 99.7%
     - 59.7% (78.3%)
   * - tanh 2.2 Gb/s
     - 5, 8
     - 100%
     - 47.0% (78.0%)
   * - Lorentzian 0.9 Gb/s
     - 6, 12
     - 99.7%
     - 86.7% (98.0%)
   * - Lorentzian 1.5 Gb/s
     - 6, 12
     - 100%
     - 84.7% (97.0%)
   * - Lorentzian 2.2 Gb/s
     - 7, 12
     - 100%
     - 87.0% (97.7%)

With the accumulators loaded half a step up and the integral step of the
timing loop rounded, the same check gave the mark in 98.3%, 99.7% and 100%
(tanh) and 99.7%, 100% and 100% (Lorentzian), and the timing held over the
codeword in 49.0%, 61.3% and 44.3% (tanh) and 87.7%, 84.3% and 84.7%
(Lorentzian), at 0.9, 1.5 and 2.2 Gb/s. Every change from the table is within
the spread of 300 trials, and the same seven checks fail.

The noiseless sectors of all twelve zones sync on the primary mark and decode
exactly in one global iteration. At 20 dB the check fails the mark on the
tanh zone at 0.9 Gb/s and the hold over the codeword on all six zones. On the
zone files of the previous revision (tracking gains divided by the rate,
MRK_LEN 4 on four zones, the unscaled loop and ``h`` in the main path) the
mark was found in 93.2%, 95.3% and 99.0% on the tanh zones and the timing held
over the codeword in 0.6% to 77.5% of the trials.

``tb_timing`` programs its own settings. In ``tb_top`` the use case 1 runs,
``next_sector_4k``, ``dc_offset_tanh``, ``mra_tanh``, ``edge_list_short``,
``noiseless_zones_512``, ``noiseless_zones_512_swap``, ``noiseless_zones_4k``,
``long_eepr4_seams`` and the sync tests on zone files (``long_sync_tanh_*``, ``long_sync_lorentz_*_20db`` and
``long_sync_op_*``) load them, and the loss sweep reads the tanh zones and the
Lorentzian zone at 2.2 Gb/s.

Measured results
----------------

The table gives the measured figures of CI, the unit benches, the top-level
runs and the model in full. The README sets the targets of the requirements
beside a summary of them. Where a figure was not measured on this revision,
its row says so. The last column gives the
make target that measured it, and ``+test=NAME`` or ``+only=NAME`` runs one
test of a bench on its own.

.. list-table::
   :header-rows: 1
   :widths: 24 46 14 16

   * - Item
     - Measured
     - Target or budget
     - Make target
   * - ``.ci/run`` on a clean clone, two cores (``taskset -c 0,1 .ci/run``,
       other work kept off both cores)
     - 168.9 minutes (10,134 s) on revision cea2c8c, passed, started beside a
       six-core run of the same revision (102.1 minutes) with the decoder's
       gate-level build beside both for their first 50 minutes: ``make
       test`` 2,727 s (451 passed) with ``make lint`` 328 s, ``make elab``
       1,350 s and ``make formal`` 2,065 s beside it, then ``make
       coverage-ci`` 2,271 s and ``make mutants-ci`` 5,136 s (36 killed,
       three proved). That is over the 120 minutes of a landing.
       121.9 minutes (7,312 s) on revision 8670e71, passed, started beside a
       six-core run of the same revision and later beside ``make
       test-full``: ``make test`` 1,749 s (421 passed) with ``make lint``
       212 s, ``make elab`` 715 s and ``make formal`` 1,225 s beside it, then
       ``make coverage-ci`` 1,565 s and ``make mutants-ci`` 3,998 s (36
       killed, three proved). That is over the 120 minutes of a landing.
       110.4 minutes (6,621 s) on revision 88783b4, passed: ``make test``
       1,939 s (339 passed, 0 failed) with ``make lint`` 301 s, ``make elab``
       1,105 s and ``make formal`` 1,433 s beside it, then
       ``make coverage-ci`` 1,784 s (32 passed) and ``make mutants-ci``
       2,898 s (with the eqy proofs). Earlier, without coverage, 30.1
       minutes on revision 3ac0c0e and 45.7 minutes on revision fa1331d.
       On revision 2d84c8a, with lint, elab and formal beside every target
       and only ``rtl/`` instrumented for coverage: ``make test`` 1,359 s
       (339 passed) with ``make lint`` 258 s, ``make elab`` 838 s and
       ``make formal`` 949 s beside it, then ``make coverage-ci`` 1,088 s
       and ``make mutants-ci`` 1,928 s (38 passed), 72.9 minutes (4,375 s)
       in all, passed. On revision bc2b037 the same command took 83.4
       minutes (5,001 s): ``make test`` 1,343 s (340 passed), ``make lint``
       259 s, ``make elab`` 810 s, ``make formal`` 912 s, ``make
       coverage-ci`` 1,120 s and ``make mutants-ci`` 2,538 s, which failed on
       row M14, whose proof script still matched the new rounding bit of the
       timing loop (fixed in 4af4aac, where the proof passes with both
       controls rejected). On revision 4af4aac ``CI=true .ci/run`` passed
       on all eight cores in 34.4 minutes (2,063 s), with ``make
       mutants-ci`` 1,148 s (35 killed, three proved). On revision c8b87b5
       ``CI=true taskset -c 0-5 .ci/run`` passed on six cores, beside a layout
       on four threads, in 56.0 minutes (3,361 s): ``make lint`` 122 s,
       ``make elab`` 272 s, ``make test`` 723 s (351 passed), ``make
       formal`` 907 s, ``make coverage-ci`` 776 s (39 passed) and ``make
       mutants-ci`` 1,862 s (35 killed, three proved). On revision b55e082
       ``CI=true .ci/run`` passed on all eight cores in 57.9 minutes
       (3,471 s): ``make lint`` 96 s, ``make elab`` 235 s, ``make test``
       648 s (351 passed), ``make formal`` 1,016 s, ``make coverage-ci``
       798 s (39 passed) and ``make mutants-ci`` 2,025 s (35 killed, three
       proved). Each target alone on the same cores (revision 4ca5dbf,
       empty object cache): ``make test`` 540 s, and on one core
       ``make lint`` 42 s, ``make elab`` 186 s and ``make formal`` 869 s
     - aim of half an hour
     - ``.ci/run``
   * - ``tb_top`` C++ compile
     - 233 s cold, 6 s from ccache, earlier revision (was about 35 minutes)
     -
     - ``make build-tb_top``
   * - ACS slice worst path at the slow corner
     - 1,115 ps (slack +531 ps); 1,206 ps (slack +434 ps) with the loop
       closed through the path memory. The target fails when the worst slack
       is negative or missing from the report
     - 1,667 ps
     - ``make acs-slice``, ``TOP=wp_acs_loop make acs-slice``
   * - LDPC local iteration, 4 KiB code
     - 285 cycles, 0.5 stall cycles per layer
     -
     - ``make bench-tb_ldpc``
   * - LDPC local iteration, 512-byte code
     - 76 cycles, 7.8 stall cycles per layer
     -
     - ``make bench-tb_ldpc``
   * - LDPC local iteration, badly ordered 4 KiB code
     - 634 cycles, 44.1 stall cycles per layer
     - decodes correctly
     - ``make bench-tb_ldpc``
   * - LDPC global iteration, 4 KiB, five local iterations
     - 1,960 cycles
     - about 2,600
     - ``make bench-tb_ldpc``
   * - LDPC decode ending on an edge-list error
     - 86 to 727 cycles with random buffer ports, no hang
     -
     - ``make bench-tb_ldpc``
   * - LDPC encoder, 4 KiB sector at 2.2 Gb/s, TLAST to ``wphy_valid``
       (encoding and FIFO prefill)
     - 377 cycles, parity spread and parity at the end
     - under half a sector time (about 5,050 cycles)
     - ``make test`` (``tb_top`` ``write_encode_time``)
   * - Detector pass, 4 KiB
     - 5,783 cycles for a later pass, no engine waiting for a seam (5,958
       before carried windows, 5,824 before the faster window turnaround)
     - about 5,700
     - ``make bench-tb_sova`` (``pass_4k``)
   * - Release of a 512-byte MTR packet, TREADY high
     - 673 cycles from first to last beat for 683 block codewords
     - one codeword per cycle
     - ``make test-full`` (``tb_top`` ``mtr_clean``)
   * - Timing lock on the tanh channel at 26 dB, random phase, +-0.3%
     - 24 of 24 trials within 0.15 bit at the mark and 0.2 bit tracking
     - all
     - ``make bench-tb_timing``
   * - Equalizer and timing with LMS on, noiseless 4 KiB at 2.2 Gb/s
     - error 2.65 rms in the first window, 2.58 in the last, tracking within
       0.064 bit (0.150 bit before the integral step of the timing loop was
       rounded)
     - no drift
     - ``make bench-tb_timing``
   * - Baseline loop and LMS gear on, tanh channel at 26 dB with 10% DC, four
       zone rates
     - bit-exact with the model in 4 of 4 trials (BLC_SHIFT 5 beside DC_SHIFT
       8, EQ_GEAR 2 from gated beat 32), including the baseline error at the
       equalizer port
     -
     - ``make bench-tb_timing`` (``bitexact_adapt``)
   * - 1,024-bit zero pad run, 2.2 Gb/s
     - error 2.50 rms before, 2.94 after, tracking within 0.081 bit (0.166
       bit before the integral step was rounded)
     - tracking within 0.2 bit
     - ``make bench-tb_timing``
   * - Trained preamble decisions, tanh channel with PR(12321), 2.2 Gb/s, 20
       dB, 40 trials
     - bit-exact with the model; 39 of 40 trials with at least 90% of the
       judged decisions equal to the written preamble (97.7% overall), against
       0 of 40 (57.2%) without training
     -
     - ``make bench-tb_timing``
   * - Sync mark at first opportunity, Lorentzian 2.5 with EEPR4, random
       phase, +-0.3%
     - 1,000 of 1,000 at 2.2, 1.5 and 0.9 Gb/s at 26 dB; 1,000, 999 and 1,000
       at 20 dB (1,000, 999 and 999 before the integral step was rounded)
     - 99%
     - ``make bench-tb_timing``
   * - Sync mark at first opportunity, tanh 1.5 with PR(12321), random phase,
       +-0.3%, 20 dB
     - 997, 1,000 and 1,000 of 1,000 at 2.2, 1.5 and 0.9 Gb/s (997, 950 and
       910 without band-limiting the main path)
     - 99%
     - ``make bench-tb_timing`` (``sync_tanh_*_20db``)
   * - Timing slips per 1,000 sectors (mark in place, codeword lost),
       Lorentzian trials at 20 dB
     - 0, 1 and 1 at 2.2, 1.5 and 0.9 Gb/s, against 3, 5 and 3 on the previous
       revision
     -
     - ``make bench-tb_timing``
   * - Frequency acquisition, tanh channel at 26 dB, +-0.3%, 16 starting
       phases over one bit at each of 2.2, 1.5 and 0.9 Gb/s
     - 96 of 96 bit-exact, synced at the first opportunity and within 0.15 bit
       at the mark and 0.2 bit tracking, worst mark error 0.109 bit (87 of 96
       and 0.482 bit on an earlier revision)
     - all
     - ``make bench-tb_timing`` (``freq_acq_worst_phase``)
   * - Zero-phase start with ``rgate`` dropped in each cycle around its
       steps, tanh channel at 26 dB, +0.3%, 2.2, 1.5 and 0.9 Gb/s
     - 42 of 42 trials bit-exact with the model, with the report, the lock
       and the interpolator output that the gate rule gives
     - all
     - ``make bench-tb_timing`` (``zps_gate_fall``)
   * - Sync mark at first opportunity at the top level
     - 1,000 of 1,000 on each tanh zone file with PR(12321) at the zone
       table's 20 dB (``long_sync_tanh_0g9_20db``, ``_1g5_20db``,
       ``_2g2_20db``; 985, 986 and 999 on an earlier revision), on each
       Lorentzian zone file at 20 dB (``long_sync_lorentz_*_20db``), on the
       noiseless tanh channel at 2.2 Gb/s (``long_sync_statistic``), on each
       Lorentzian zone with EEPR4 at 26 dB (``long_sync_0g9``, ``_1g5``,
       ``_2g2``) and on each tanh zone file at 28 dB (``long_sync_tanh_0g9``,
       ``_1g5``, ``_2g2``), and at the operating points of the zone files
       (``long_sync_op_*``), bit-exact with the model in every trial, on
       revision 42fce73 (each test run alone with
       ``+test=long_sync_...``). On revision c8b87b5, with the framing check
       of the backup mark, ``long_sync_2g2`` and ``long_sync_statistic``
       find 1,000 of 1,000 again, and ``long_sync_tanh_2g2_20db`` and
       ``long_sync_tanh_0g9_20db`` 996 and 994, the misses all ending as no
       sync. The other runs were not repeated
     - 99%
     - ``make test-long``
   * - Sync mark at first opportunity with the zone files, model, 300 trials
       at the 20 dB reference noise
     - mark in 98.0%, 99.7%, 100% (tanh) and 99.7%, 100%, 100% (Lorentzian) at
       0.9, 1.5, 2.2 Gb/s; timing held over the whole codeword in 50.3%,
       59.7%, 47.0% (tanh) and 86.7%, 84.7%, 87.0% (Lorentzian); all twelve
       noiseless sectors exact
     - 99%
     - measured with ``build/zones/gen_zones --check --trials 300`` on
       revision c8a4433 (see Results in the model)
   * - Use case 1 at 32 dB on the outer zone file, a four-iteration sector
       every eighth (hard sectors with a 6x asperity and 23 and 4 written-in
       errors)
     - 16 of 16 sectors bit-exact, no stall, no cut, gates every 10,176
       cycles; the hard sectors start their release 4.35 and 4.41 and end it
       4.40 and 4.46 sector times after their gates, against the third
       follower's lead point at 3.95; detector utilization 58.2%, decoder
       13.7% over 174,297 cycles
     - hard sector about 3.8 sector times (DR-9)
     - ``make test-long`` (``long_use_case_1``)
   * - Recovery after a 4 KiB sector with noise of half the ADC scale over its
       codeword, tanh 2.2 Gb/s at 30 dB
     - the noisy sector ends as truncated, and the next two clean sectors
       decode (good in one global iteration), bit-exact with the model
     - both later sectors decode
     - ``make test-full`` (``next_sector_4k``)
   * - Sync mark at first opportunity at the top level, each 512-byte zone
       file at its operating point (see Operating points in the top-level test
       plan)
     - 1,000 of 1,000 on each of the six 512-byte zone files, the tanh zones
       at 28 dB and the Lorentzian zones at 28, 22 and 24 dB (0.9, 1.5 and
       2.2 Gb/s), bit-exact with the model in every trial, on revision
       430afb9. Tanh 2.2 Gb/s gave 581 on an earlier revision
     - 99%
     - ``make test-long`` (``long_sync_op_*``)
   * - DC offset, 32 sectors on the tanh zone at 2.2 Gb/s, 10% DC, operating
       point 28 dB
     - 32 of 32 decoded, every packet bit-exact with the model (30 of 32 on
       the previous revision)
     - at most 2 failed
     - ``make test-full`` (``dc_offset_tanh``)
   * - Sync with one front end carried across trials, model, 300 trials at 20
       dB
     - mark at the first opportunity in 98.7% (``tanh_0900_512``), 99.7%
       (``tanh_2200_512``) and 100% (``lorentz_2200_512``), against 28.3%,
       89.7% and 100% before the baseline wait and window
     - 99%
     - measured with ``build/zones/gen_zones --check --carry --trials 300``
       on revision c8a4433
   * - Detector decisions of every pass against the branch table
     - ``long_mtr_seams``: 24 sectors at 21 dB, 9 of them with several global
       iterations, 42 passes (18 later) and 322,560 decisions with no
       violation; ``long_eepr4_seams``: eight 4 KiB sectors at 26 dB on the
       Lorentzian zone file with 150 flipped bits each, 5 with several global
       iterations, 20 passes (12 later) and 737,280 decisions with no
       violation; no assertion fired in either
     - no violation
     - ``make test-long`` (``long_mtr_seams``, ``long_eepr4_seams``)
   * - MTR and seam runs after the end mask and carried windows
     - ``mtr_clean``, ``mtr_noisy``, ``mtr_noisy_25db``,
       ``mtr_checker_catch``, ``metrics_stalls`` and ``long_mtr_noisy`` pass,
       and ``long_mtr_noisy_25db_seeds`` passes from all eight inherited seeds
       (187,034 cycles), each run on its own
     -
     - ``make test-full``, ``make test-long``
   * - Cut accounting of ``long_mtr_noisy``
     - 17 cut sectors against 17 cut actions, 11 cut in a detector pass and 6
       in a decode, each matched by the test (18 against 18 before the faster
       detector turnaround, which moves the cut points). An earlier front-end
       revision gave 19 against 18, where one sector was cut while it waited
       for the decoder, which the scheduler chapter gives no port action
     - every cut sector matched
     - ``make test-long`` (``long_mtr_noisy``)
   * - Use case 1 at full load on the outer zone file, 16 back-to-back 4 KiB
       sectors at 2.2 Gb/s, 32 dB (normal sectors with 75 written-in errors,
       hard sectors with a 9x asperity and 6 and 24 written-in errors)
     - every normal sector in one global iteration with all five local
       iterations, the hard sectors 3 and 11 in four; 16 of 16 bit-exact in
       data, status and first-pass LLRs, in order, no overrun, no cut; gates
       every 10,176 cycles; both hard sectors start their release 4.53 and end
       it 4.58 sector times after their gates, against the third follower's
       lead point at 3.95; detector utilization 57.6%, decoder 22.7% over
       176,108 cycles
     - one global plus five local iterations per sector at 2.2 Gb/s, a
       four-global sector every eighth, no stall; hard sector about 3.8 sector
       times (DR-9)
     - ``make test-long`` (``long_use_case_1_full``)
   * - Use case 1 near the operating point, 24 undamaged 4 KiB sectors on the
       outer zone file
     - the model decodes every sector at 28 to 26 dB and fails 1 of 24 at 25
       dB. There the device leaves sector 16 not converged after four global
       iterations, once and in order and bit-exact with the model, and the
       other 23 decode bit-exact with no cut. Detector utilization 49.4%,
       decoder 10.6% over 251,602 cycles. Before the accumulator load and the
       integral step of the timing loop changed, the run went down to 24 dB
       and failed 2 of 24 there, one of them truncated
     - failed sectors leave once, in order, flagged
     - ``make test-long`` (``long_use_case_1_op``)
   * - Core size, eight engines counted
     - 3,004,203 cells (engines 61.4%), units at mixed revisions (see the
       implementation chapter)
     -
     - ``make synth``
   * - RAM wrapper shapes
     - the four ``wp_ram_sp`` and seven ``wp_ram_1r1w`` shapes of ``wp_top``,
       macro-mapped and behavioural, each match a reference memory (22 of 22,
       bounded at six cycles from any contents, 24 minutes on a shared
       machine)
     -
     - ``make ram-macros``
   * - Fixed-point loss, tanh 2.2 Gb/s, 512 bytes, with the accumulators
       loaded half a step up and the rounded integral step (revision 42fce73)
     - 0.13 dB at sector failure rate 1e-2 (95% interval -0.02 to 0.29),
       6,377 sectors at each of 24 to 27 dB; 0.25 dB at detector BER 1e-3
       (0.06 to 0.47), 10,000 sectors at each of 26 to 29 dB; every failure a
       timing slip (see Measured loss)
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--workers 5 --budget 12000 --zone
       tanh_2g2_512 --subst tapstep"`` and ``make accuracy
       ACCURACY_ARGS="--workers 5 --zone tanh_2g2_512 --points 26,27,28,29
       --sectors 10000 --seed-base 11000000"``
   * - Fixed-point loss, tanh 2.2 Gb/s, 4 KiB, 3,075 sectors at each of 25
       to 28 dB, 63% of the plan (revision 42fce73)
     - 0.30 dB at sector failure rate 1e-2 (95% interval 0.08 dB to open) and
       0.17 dB at detector BER 1e-3 (0.03 to 0.74, open); the bit-true front
       end loses the mark in 18 sectors where the floating-point chain loses
       none
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--workers 5 --budget 15000 --zone
       tanh_2g2_4k"``
   * - Fixed-point loss, Lorentzian EEPR4 2.2 Gb/s, 512 bytes, 5,000 sectors
       at each of 21 to 27 dB (revision 42fce73)
     - -0.58 dB at sector failure rate 1e-2 (95% interval -0.89 to -0.24) and
       -0.54 dB at detector BER 1e-3 (-1.21 to -0.16): the bit-true chain is
       ahead, because the floating-point front end slips more often on this
       zone
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--workers 5 --zone lorentz_2g2_512
       --points 21,22,23,24,25,26,27 --sectors 5000 --seed-base 9000000"``
   * - Fixed-point loss in the pilots of the slower zones, 60 sectors a point
       from 18 to 34 dB (revision 42fce73)
     - at detector BER 1e-3: tanh 0.19 dB at 0.9 Gb/s and 0.17 dB at 1.5
       Gb/s, Lorentzian -0.06 and -0.67 dB; at sector failure rate 1e-2: tanh
       1.65 and 0.27 dB, Lorentzian -0.27 and 0.27 dB. A pilot of 60 sectors
       a point cannot see a rate of 1e-2 and takes the first point without a
       failure as the crossing, so its intervals are open or wide (tanh
       0.9 Gb/s FER 0.00 to 2.19 dB) and these figures are coarse
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--workers 2 --zone tanh_0g9_512
       --pilot"`` (and ``tanh_1g5_512``, ``lorentz_0g9_512``,
       ``lorentz_1g5_512``)
   * - Fixed-point loss at sector failure rate 1e-2 by front-end stage, tanh
       2.2 Gb/s, 512 bytes, 1,500 sectors at each of 25 to 28 dB, with the
       accumulators loaded on a step and the integral step truncated, as
       before the fix, and the seeds of the points then 1,000 apart (see
       Where the tanh loss comes from)
     - gap 0.76 dB (95% interval 0.36 dB to open), every failure a timing
       slip; the floating-point equalizer filter closes 0.53 dB (0.16 to
       1.13), every other stage alone at most 0.21 dB
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--zone tanh_2g2_512 --points
       25,26,27,28 --sectors 1500 --subst all,float --workers 3"``
   * - The same with the equalizer gains rounded from their accumulators, the
       change that the load half a step up now makes, 1,400 sectors at
       each of 25 to 27 dB on other seeds
     - gap 0.27 dB against 0.83 dB for the bit-true chain, intervals open
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--zone tanh_2g2_512 --points 25,26,27
       --sectors 1400 --seed-base 5000000 --subst filter,tapround,tapwide
       --workers 3"``
   * - The same with the accumulators loaded half a step up, 1,500 sectors at
       each of 25 to 27 dB on a third set of seeds, before that load became
       the rule (``tapcentre`` now equals the bit-true chain)
     - gap 0.03 dB (95% interval -0.25 dB to open) against 0.40 dB (0.03 dB
       to open) for the bit-true chain
     - 0.3 dB
     - ``make accuracy ACCURACY_ARGS="--zone tanh_2g2_512 --points 25,26,27
       --sectors 1500 --seed-base 7000000 --subst tapcentre --workers 3"``
   * - Mutants
     - 38 rows in ``make mutants-ci`` on two cores (revision 3ac0c0e):
       35 killed, M07, M14 and M37 proved equivalent by eqy in the same run,
       none waived. The eight rows that left the table when their lines were
       rewritten are back (see Mutants)
     - 30 rows, each survivor killed or proved equivalent, at most two waived
     - ``make mutants-ci``
   * - Code and functional coverage of ``tb_top`` over ``+test=all`` (81
       tests, each in its own process)
     - lines 97.4% (2,837 of 2,913 counted line and branch points, 18
       excluded with their reasons; 96.8% of 2,931 raw), toggles 94.4%;
       every one of the 66 units at 90% of lines with the exclusions
       (``wp_metrics_count`` and ``wp_ram_sp`` at 88.9% and 22.7% raw);
       66 of 66 counted cover points hit, ``write_underrun`` excluded. 81
       passed in 77.7 minutes, two at a time on a shared machine, on
       revision 06a6dc5, whose RTL and benches are this revision's
     - 90% of lines in every unit, every cover point
     - ``make coverage``
   * - Line coverage of ``tb_top`` over ``+test=ci`` with ``write_mtr`` and
       ``write_wrong_length`` (32 tests, each in its own process)
     - 96.9% of lines (2,824 of 2,913 counted points), every unit at 90% with
       the exclusions, lowest ``wp_ldpc_enc`` 90.2%; 32 passed. On revision
       2ab5c4e with ``JOBS=2`` on a machine shared with other builds (load 20
       to 24 on 8 cores): build 45.7 minutes (46 CPU-minutes, against 12.8
       minutes and 14 CPU-minutes for the plain ``tb_top`` build measured
       next), the 30 tests of the CI set 25.9 minutes (26 CPU-minutes, against
       4.3 minutes and 6 CPU-minutes for a plain run of them in two
       processes), the two added tests about one CPU-minute. With only
       ``rtl/`` instrumented (revision 2d84c8a): 97.0% (2,836 of 2,925
       counted points), the same lowest units, 32 passed, 1,088 s in
       ``.ci/run`` on two cores (build about 810 s, tests 4.6 minutes). On the
       shared machine a cold build took 1,198 CPU-seconds against 597 for the
       plain ``tb_top`` build, and the 32 tests 598 CPU-seconds
     - 90% of lines in every unit
     - ``make coverage-ci``


Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults of the RTL.
They are deliberate test bugs. ``dv/mutants/run.py`` applies each row to its
own copy of the tree, never to the design, builds the bench that the row names
and runs it with the row's plus-arguments (a dash runs the bench's default
selection). A row is killed when a test that passes on the unmutated copy
fails, when a bound checker fires that did not fire there, or when the
testbench's cycle watchdog expires. A build error, a crash or the wall-clock
limit is never a kill, and it fails the row.

A row gives its unit, its kind (control or data), the file and module, the
operator, the bench and its arguments, and the old and new text of the line.
The runner finds the line by its old text, which must occur exactly once in
the tree, so a row follows a line that moves to another file. This is the case
for M05 (now in ``wp_det_jobs.v``) and for M19 and M31 (now in
``wp_sova_out.v``). ``dv/mutants/draw.py`` drew the first 30 rows with
``shuf`` across the units' lines, half of them in control logic, each with an
operator from a fixed list (``invert_condition``, ``swap_equality``,
``constant_off_by_one``, ``swap_and_or``, ``drop_term`` and ``stuck_reset``).
Later draws only append rows.

Survivors
~~~~~~~~~

A row that survives its bench needs a test that kills it or a proof that it
is equivalent to the design. At most two rows may be waived, each with its
reason in ``dv/mutants/waivers.txt``. None is waived.

A row that survives its bench and is listed in ``dv/mutants/proofs.txt`` is
proved equivalent with eqy in the same mutant run, so ``make mutants-ci``
passes such a row only when its proof has run there. The unmodified module is
the gold design and a copy with the row applied is the gate, both read with
``read_slang``. Each setup in ``syn/eqy`` leaves the nets that the row changes
unmatched, together with the nets that keep the change from the outputs, so
that one partition holds the whole argument. SAT induction proves the other
partitions, and property-directed reachability (abc pdr) proves those that
induction cannot. eqy starts the gold copy with every register undefined and
the gate copy with any value, and compares a net only where the gold value is
defined, so a row that changes a reset value is checked from the first reset
on. Every proof runs with controls, one-line faults of the same module that
the same setup must reject with a counterexample. A row fails when its proof
errors, leaves a partition undecided, is missing or reaches
``MUTANT_PROOF_TIMEOUT`` (1,800 s for each eqy run), and also when a control
is not rejected. ``make mutant-proofs`` runs the same proofs alone. The times
below were measured with it on one core of a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 10 22 36 16 16

   * - Row
     - Setup
     - Controls
     - Proof
     - Controls
   * - M07
     - ``sova_pm_seam``
     - seam count cleared to one
     - 312 s
     - 228 s
   * - M14
     - ``timing_loop_acq_len``
     - row M34, inverted gear select
     - 11 s
     - 10 s, 8 s
   * - M37
     - ``eq_tone_sum``
     - tone sum operand one sign bit short
     - 103 s
     - 89 s

M07 and M37 were waived by argument before these proofs, and M14 was proved
by a SymbiYosys miter outside the mutant run. The eqy setups replace all
three.

Rows that came back
~~~~~~~~~~~~~~~~~~~

Eight rows left the table when their lines were rewritten: M21, M25 and M29
when the write path and the metrics snapshot rule were built, M23 with the
equalizer threshold rewrite, M16 with the sector buffer rewrite, and M08, M10
and M32 when the interpolator's coefficient table gained its second band.
``draw.py`` drew M31 to M38 in their place. All eight are back as extra rows
at the end of the table, each with its first fault on the line that now does
the same job.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Line and fault when drawn
     - Line that does the job now, same fault
   * - M08, M10, M32
     - entries 6, 8 and 14 of the 64-entry table in ``wp_interp_coef``, the
       second coefficient one higher
     - entries 6, 8 and 14 of the first band, which hold the same
       coefficients
   * - M16
     - ``dext_bank_used[j] = dext_stage_valid_reg &&`` in ``wp_sbuf``, with
       ``||``
     - ``dext_bank_next_used[j] = dext_valid &&``, the bank use of the
       extrinsic write, now taken one stage earlier
   * - M21
     - ``assign wphy_precomp = 12'd0;`` in ``wp_top``, with ``12'd1``
     - the value of ``wphy_precomp`` while ``wphy_valid`` is low in
       ``wp_wout_phy``, with a one in its lowest bit
   * - M23
     - ``(dnear_reg[p&3] <<< 1) + denergy_d_reg[0]`` into ``cm01_reg`` in
       ``wp_eq_const``, shifted by two
     - ``(dnear_reg[p] <<< 1) + denergy_d_reg[0]``, shifted by two
   * - M25, M29
     - ``fails_reg <= fails_reg + 1'b1;`` and
       ``sectors_reg <= sectors_reg + 1'b1;`` in ``wp_metrics``, with the
       increment dropped
     - the increment input of the ``u_fails`` and ``u_sectors`` counters,
       tied to zero

No row's fault was rewritten. Some rows now name one test of their bench
instead of its whole selection, so that a whole-design row runs in minutes.
M01, M17 and M30 run ``clean_2g2_512``, M09 runs ``format_scrambler_off``,
M12 runs ``cut_pressure``, because ``noisy_512`` no longer cancels a detector
pass on the current front end, and M38 runs ``apb_duplicate_close``, because
``apb_errors`` places no CLOSE read in the cycle that the row changes. M27
moved from ``tb_top`` to the RAM wrapper check (``ram_macros``).

Faults found outside the draw
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows after the returned ones hold faults that were found outside the draw and
passed every test, each run against the test written for it. Their operators
need not be among those of ``draw.py``.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Line and fault
     - Test and checks that kill it
   * - M39
     - ``irq_reg <= 1'b0;`` in the reset branch of ``wp_ctrl`` dropped
       (``drop_reset``), so ``irq`` shows in the first cycle after a reset the
       level it had before the reset, and is unknown there after the first
       reset in a four-state simulator
     - ``apb_irq_reset``, which resets the core while ``irq`` is high. The
       bench's interrupt rule and the bound assertion ``a_irq_after_reset``
       fire in that test too. None of the other tests of ``+test=ci`` resets
       the core while ``irq`` is high, so on the bench's seed they pass with
       the fault. On a seed that starts ``irq_reg`` at one, the assertion
       fires in the first cycle after the first reset of any test (seeds 5
       and 6 of ``apb_reset``)

Results
~~~~~~~

The table gives the result of rows M01 to M38 in the ``.ci/run`` of revision
3ac0c0e on two cores, where ``make mutants-ci`` closed with ``mutants: 38
rows: 35 killed, 3 proved, 0 waived, 0 known, 0 survived, 0 not run`` and
``38 passed, 0 failed`` in 1,020 s. Row M39 came later, and its result is from
the ``.ci/run`` of revision 8670e71 on six cores, which closed with
``mutants: 39 rows: 36 killed, 3 proved, 0 waived, 0 known, 0 survived, 0 not
run`` in 2,665 s. The ``.ci/run`` of revision cea2c8c on six cores closed
with the same line in 3,082 s. A row killed by several tests names the first three.

.. list-table:: Mutant rows in the CI runs (make mutants-ci)
   :header-rows: 1
   :widths: 7 10 9 20 14 40

   * - Row
     - Unit
     - Kind
     - Operator
     - Bench
     - Result
   * - M01
     - sched
     - control
     - ``swap_and_or``
     - tb_top ``clean_2g2_512``
     - killed, fails ``clean_2g2_512``
   * - M02
     - eq
     - control
     - ``invert_condition``
     - tb_timing
     - killed, fails ``bitexact``
   * - M03
     - frame
     - control
     - ``invert_condition``
     - tb_timing
     - killed, fails ``bitexact``
   * - M04
     - frame
     - control
     - ``stuck_reset``
     - tb_timing
     - killed, fails ``reset_mid_sector``
   * - M05
     - sova
     - control
     - ``constant_off_by_one``
     - tb_sova
     - killed, fails ``noiseless``, ``noiseless_precoder``, ``noisy_pmem24`` and others
   * - M06
     - timing
     - control
     - ``stuck_reset``
     - tb_timing
     - killed, bound checker ``a_beat_gated`` fires
   * - M07
     - sova
     - control
     - ``constant_off_by_one``
     - tb_sova
     - survives its bench, proved equivalent by eqy in 231 s, control rejected in 205 s
   * - M08
     - timing
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M09
     - release
     - control
     - ``swap_and_or``
     - tb_top ``format_scrambler_off``
     - killed, fails ``format_scrambler_off``
   * - M10
     - timing
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M11
     - cond
     - control
     - ``stuck_reset``
     - tb_timing
     - killed, fails ``bitexact``, ``lock_noiseless``
   * - M12
     - sched
     - control
     - ``stuck_reset``
     - tb_top ``cut_pressure``
     - killed, fails ``cut_pressure``
   * - M13
     - ldpc
     - data
     - ``drop_term``
     - tb_ldpc
     - killed, fails ``noiseless``
   * - M14
     - timing
     - control
     - ``stuck_reset``
     - tb_timing
     - survives its bench, proved equivalent by eqy in 13 s, controls rejected in 20 s and 19 s
   * - M15
     - eq
     - control
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M16
     - sbuf
     - control
     - ``swap_and_or``
     - tb_top ``clean_2g2_512``
     - killed, fails ``clean_2g2_512``
   * - M17
     - sbuf
     - control
     - ``invert_condition``
     - tb_top ``clean_2g2_512``
     - killed, fails ``clean_2g2_512``
   * - M18
     - ldpc
     - control
     - ``stuck_reset``
     - tb_ldpc
     - killed, fails ``noiseless``
   * - M19
     - sova
     - data
     - ``constant_off_by_one``
     - tb_sova
     - killed, fails ``concurrent_slot0``, ``mtr_low_snr``, ``mtr_parity_split`` and others
   * - M20
     - sova
     - data
     - ``constant_off_by_one``
     - tb_sova
     - killed, fails ``concurrent_slot0``, ``concurrent_slot1``, ``mtr_low_snr`` and others
   * - M21
     - wout
     - data
     - ``constant_off_by_one``
     - tb_top ``write_encode_512``
     - killed, bound checker ``a_data_reset`` fires
   * - M22
     - ldpc
     - data
     - ``constant_off_by_one``
     - tb_ldpc
     - killed, fails ``noiseless``
   * - M23
     - eq
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M24
     - eq
     - data
     - ``drop_term``
     - tb_timing
     - killed, fails ``bitexact_eepr4``
   * - M25
     - ctrl
     - data
     - ``drop_term``
     - tb_top ``metrics_events``
     - killed, fails ``metrics_events``
   * - M26
     - frame
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``sync_err_all_mismatch``
   * - M27
     - ram
     - data
     - ``constant_off_by_one``
     - ram_macros
     - killed, fails ``ram_sp_288x288_macro``
   * - M28
     - frame
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M29
     - ctrl
     - data
     - ``drop_term``
     - tb_top ``metrics_events``
     - killed, fails ``metrics_events``
   * - M30
     - sbuf
     - data
     - ``drop_term``
     - tb_top ``clean_2g2_512``
     - killed, fails ``clean_2g2_512``
   * - M31
     - sova
     - data
     - ``drop_term``
     - tb_sova
     - killed, fails ``after_flush``, ``mtr_low_snr``, ``noisy_pmem24`` and others
   * - M32
     - timing
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M33
     - timing
     - data
     - ``drop_term``
     - tb_timing
     - killed, fails ``bitexact``, ``lock_noiseless``
   * - M34
     - timing
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M35
     - timing
     - control
     - ``invert_condition``
     - tb_timing
     - killed, fails ``bitexact``, ``lock_noiseless``
   * - M36
     - timing
     - data
     - ``constant_off_by_one``
     - tb_timing
     - killed, fails ``bitexact``
   * - M37
     - eq
     - data
     - ``constant_off_by_one``
     - tb_timing
     - survives its bench, proved equivalent by eqy in 100 s, control rejected in 83 s
   * - M38
     - ctrl
     - data
     - ``constant_off_by_one``
     - tb_top ``apb_duplicate_close``
     - killed, fails ``apb_duplicate_close``
   * - M39
     - ctrl
     - control
     - ``drop_reset``
     - tb_top ``apb_irq_reset``
     - killed, fails ``apb_irq_reset``

Coverage
--------

Code and functional coverage are measured on ``tb_top`` alone, in a build of
its own. ``make coverage`` verilates the bench and the detector engine library
with ``--coverage-line --coverage-toggle --coverage-user`` into
``build/cov``, runs every test of ``+test=all`` in its own process
(``COVER_JOBS`` at a time, ``COVER_ARGS`` to choose other tests), merges the
data files with ``verilator_coverage`` and writes
``build/cov/coverage_report.txt`` and ``build/cov/uncovered_lines.txt``. The
report reads the merged data file, because ``get_coverage()`` returns 0 in
this Verilator. It gives line and toggle coverage for every RTL module, with
the instances of a module merged, and the hit count of every bin of the
top-level covergroups with the tests that hit it. The unit benches
(``tb_sova``, ``tb_ldpc`` and ``tb_timing``) and the long tests are not part
of the measurement.

The target is 90% of lines in every unit and every cover point of the test
plan, counted without the points in ``dv/coverage_exclusions.txt``. That list
holds only points that no simulation from the ports can reach, each with its
reason. These are the constant functions of ``wp_ram_sp`` (17 points), the
saturation of ``wp_metrics_count`` (one point) and the bin
``write_underrun``. A point that is merely unhit stays counted. A row names
the unit, the file, the kind of point, an anchor and the reason. The anchor of
a line point is text that must occur on exactly one line of the RTL file, so
the row follows a line that moves. The anchor of a bin is its name in the
data. The report gives the line figure of every unit both raw and with the
exclusions taken out, and lists every exclusion with its reason.

The bins are read from the covergroups in ``dv/tb_top/tb_cover.svh`` and
compared with those of the data. A bin that the bench defines and the data
lacks is reported as missing from the data, never as hit, which is what you
see when you add a bin to the bench and report older data again.

``make coverage-report`` reports the merged data in ``build/cov`` again, with
no build and no test run. It reads ``coverage.dat`` and the test logs in
``build/cov/tests``, which hold the ``cover`` lines. ``make coverage`` also
writes ``build/cov/coverage_run.txt`` with its revision and the merged tests,
and the report of that data shows this revision next to that of your tree.
Data without that file is reported as not tied to any revision.

Both targets fail in the cases below. A unit below the target is reported and
does not fail them, but it fails ``make coverage-ci`` (below).

* A test gives no result or no data file, or a test outside
  ``dv/known_failures.txt`` fails (``make coverage`` only).
* A line of the data file cannot be parsed, or the line, toggle or covergroup
  section or one of the five covergroups is missing.
* The bins of the bench and of the data differ, or a covergroup uses syntax
  that the script does not read.
* A row of the exclusion list cannot be read, its anchor is on no line or on
  several, it matches no point of the data or more than one, or the point it
  excludes was hit.

Line coverage counts Verilator's line and branch points. Toggle coverage
counts every bit of every signal in both directions, so wide buses whose
upper bits never move (counters, saturating sums) keep it well below line
coverage. No toggle point is excluded.

Line coverage in CI
~~~~~~~~~~~~~~~~~~~

``make coverage-ci`` is the coverage check that ``.ci/run`` runs after
``make test``. It verilates ``tb_top`` and the detector engine library with
``--coverage-line`` alone into ``build/cov-ci``, with the bench's own files
(everything under ``dv/``, bound checkers included) left uninstrumented by
``dv/cover_rtl.vlt``. Only points in ``rtl/`` count toward a unit, so the
report is the same as with the whole bench instrumented. The build takes about
twice the CPU time of the plain bench instead of about three and a half times,
and the tests about a third of what they took with the bench instrumented. It
runs the CI set with
``write_mtr`` and ``write_wrong_length`` added (``COVER_CI_ARGS``, by default
``+test=ci,write_mtr,write_wrong_length``) one test per process, and reports
as ``make coverage`` does, with the exclusion list applied. It fails when a
unit is below 90% of its counted lines, when a test outside
``dv/known_failures.txt`` fails, and in every case listed above except those
of toggles and bins, which it does not report. The bin rows of the exclusion
list are read and checked against the bench but not matched to the data.
Three units (``wp_frame_popcount``, ``wp_wout`` and ``wp_top``) have no line
point in the data, and the report names them.

The CI set alone leaves two units below the target (``wp_release`` at 83.6%
and ``wp_wenc_intake`` at 74.2%). Each test of ``+test=all`` that could reach
them was run with coverage and merged with the CI set, and the cheapest pair
that lifts both was taken. ``write_mtr`` covers the block decode of the
release (``wp_release`` 98.4%) and part of the intake, and
``write_wrong_length`` the rest of the intake (``wp_wenc_intake`` 92.8%).
Both run only in this check, so ``make test`` and the test plan's CI set are
unchanged.

The check builds a bench of its own instead of instrumenting the one of
``make test``. ``make mutants-ci`` takes the plain ``tb_top`` and ``tb_sova``
in ``build`` as its unmutated benches, and its rows compile plain benches from
the object cache that the plain build fills. An instrumented bench in their
place would be the unmutated run that every plain row is compared with, and
its objects would serve none of the row builds. The plain build is needed
either way, so building with coverage in its place would not save a build.
``build/cov-ci`` has an object cache of its own for the same reason.

The table gives the line figures of ``make coverage-ci`` by unit, with the
exclusions taken out. They were measured on revision 2ab5c4e, with the
target's build command and its tests run in two parts (the 30 tests of the
CI set, then the two added tests) and merged. All 32 passed.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Units
     - Counted lines hit
   * - ``wp_acs``, ``wp_branch_table``, ``wp_ctrl``, ``wp_ddnp``, ``wp_det``,
       ``wp_eq_const``, ``wp_frame_deliver``, ``wp_frame_ref``,
       ``wp_frame_score``, ``wp_interp_cordic``, ``wp_interp_lane``,
       ``wp_interp_pack``, ``wp_ldpc_final``, ``wp_ldpc_layout``,
       ``wp_ldpc_popcount``, ``wp_ldpc_read``, ``wp_ldpc_rotate``,
       ``wp_ldpc_write``, ``wp_metrics_count``, ``wp_quiet``,
       ``wp_ram_1r1w``, ``wp_ram_sp``, ``wp_release_fetch``,
       ``wp_release_inverse``, ``wp_sbuf``, ``wp_sbuf_arb``, ``wp_sched``,
       ``wp_sched_front``, ``wp_sched_pick``, ``wp_sched_report``,
       ``wp_sched_store``, ``wp_sova_in``, ``wp_sova_mask``
     - 100%
   * - ``wp_frame``, ``wp_interp_coef``, ``wp_sova_pm``, ``wp_wout_emit``,
       ``wp_release``, ``wp_cond``, ``wp_wenc``, ``wp_eq``, ``wp_eq_fdts``,
       ``wp_ldpc_edges``, ``wp_ctrl_tables``
     - 99.2% to 97.4%
   * - ``wp_interp_path``, ``wp_ctrl_zone``, ``wp_sova_out``, ``wp_agc``,
       ``wp_metrics``, ``wp_sched_reserve``, ``wp_ldpc_dec``,
       ``wp_interp_zps``, ``wp_wout_phy``, ``wp_interp``
     - 96.6% to 93.9%
   * - ``wp_wenc_intake`` 92.8%, ``wp_sched_queue`` 92.6%,
       ``wp_timing_loop`` 92.2%, ``wp_det_jobs`` 91.6%, ``wp_sched_slot``
       91.2%, ``wp_sova`` 91.2%, ``wp_ldpc_rotate_stage`` 90.9%,
       ``wp_sova_walk`` 90.9%, ``wp_ldpc_enc`` 90.2% (55 of 61)
     - below 93%
   * - Total
     - 96.9% (2,824 of 2,913 counted points, 18 excluded; 96.3% of 2,931
       raw)

``wp_ldpc_enc``, ``wp_ldpc_rotate_stage``, ``wp_sova_walk`` and ``wp_sova``
fall below the target if one more of their lines goes unhit, so a change
there may need a test added to ``COVER_CI_ARGS``.

Uncovered lines
~~~~~~~~~~~~~~~

The table lists every counted line point that ``make coverage`` left unhit on
revisions eb9fa32 and 06a6dc5 (the same points in both), by unit and line of the RTL file. The reason is taken from
the line the report names and the stimulus of the tests. Most are saturation
limits, ``default`` arms of fully decoded cases and settings that no test
programs. The excluded points of ``wp_ram_sp`` (lines 18 to 64) and
``wp_metrics_count`` (line 26) are left out, because the exclusion list gives
their reasons.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Unit
     - Lines
     - Not reached because
   * - ``wp_agc``
     - 330, 332
     - The gain never reaches GAIN_MIN or GAIN_MAX at the tests' signal levels.
   * - ``wp_cond``
     - 271
     - No DC offset drives the DC sum above its upper limit.
   * - ``wp_ctrl_tables``
     - 69
     - No table write carries a select that is not valid.
   * - ``wp_ctrl_zone``
     - 163, 172
     - The write mask of the precompensation words and the retry mask of the
       DDNP and detector words are not taken. No test writes the DDNP or
       detector words of the retry set.
   * - ``wp_det_jobs``
     - 67, 68, 70 to 73
     - Remainder entries for BT_LEN 3, 5, 6, 7, 9, 11, 13, 14, 17, 18 and 19.
       The tests load tables of 8 and 10 positions only.
   * - ``wp_det_jobs``
     - 231
     - No test programs a path memory below 16, and no job ends inside the
       first window span.
   * - ``wp_det_jobs``
     - 149, 165
     - The live jobs never spread over more than half the sequence space, so
       the sequence order never goes round in a circle and the picker never
       takes the order of acceptance (the Known issues of the README list
       this). The proof of the picker covers both orders.
   * - ``wp_eq``, ``wp_eq_fdts``
     - 739, 740; 492, 493
     - LMS accumulator and ideal-sample saturation are not reached.
   * - ``wp_frame``
     - 134
     - No LEAD setting puts the lead point before the codeword.
   * - ``wp_interp``, ``wp_timing_loop``
     - 114, 149; 344, 346, 357, 359
     - The preview and step sums and the loop's phase and frequency terms stay
       inside their limits.
   * - ``wp_timing_loop``
     - 228
     - The mark gear is never on, because every zone file has MRK_LEN 0.
   * - ``wp_interp_coef``, ``wp_interp_path``
     - 142; 96
     - ``default`` arms of cases that list every value.
   * - ``wp_interp_zps``
     - 109, 227, 236
     - No thermal asperity falls inside the zero-phase start windows of a
       preamble.
   * - ``wp_ldpc_dec``
     - 609, 619, 623, 684
     - LBUD 0, an edge-list error found in the state that line 619 decodes,
       the ``default`` state and a saturated iteration counter.
   * - ``wp_ldpc_edges``, ``wp_ldpc_rotate_stage``
     - 188; 27
     - Not reached by the tests' codes. The reason was not established.
   * - ``wp_ldpc_enc``
     - 293, 330, 333, 361
     - Writes with MB 0, 1 or 2 (the zone files have MB 4 or 8), and the
       ``default`` state.
   * - ``wp_metrics``
     - 276, 277, 283, 284
     - Saturation of the metric sums and counts, which needs more samples
       than a simulation runs.
   * - ``wp_release``, ``wp_wenc_intake``
     - 113, 150; 92
     - Block-code M of 0 or above 8, and a binding whose systematic block
       count overflows, are never programmed.
   * - ``wp_wenc_intake``
     - 304, 316, 409
     - SCR_SEED 0 in a write, and the flush and final-beat branches of lines
       316 and 409.
   * - ``wp_sched_queue``
     - 186, 188
     - The front-end report of a truncated or overrun entry that waits
       (``fe_pend``), and a drop of such an entry. The order-queue tests of
       the test plan (``overrun_no_slot`` to ``release_report``) were written
       for these lines and do not reach them. They reach line 191
       (``overrun_no_slot``, ``flush_no_slot`` and ``no_slot_reports``) and
       lines 238 and 239 (``flush_overrun_run``, a flush that meets an overrun
       run), which the whole ``make coverage`` run confirms.
   * - ``wp_sched_reserve``
     - 49
     - Saturation of the reserve total.
   * - ``wp_sched_slot``
     - 152, 155, 170, 190, 219
     - A slot never waits in its offer, accept, decode-accept or cancel
       states for more than one cycle, and no slot finishes truncated there.
   * - ``wp_sova``
     - 104, 135, 137, 166, 289
     - No path memory above 64, the discard and advance branches of lines 135
       and 137, the ``default`` state, and no a priori term beyond +-31.
   * - ``wp_sova_out``, ``wp_sova_pm``
     - 154, 158; 315
     - A window discarded while the output buffer holds a word, and a
       ``default`` state.
   * - ``wp_sova_walk``
     - 34, 38, 39
     - Remainder entries for BT_LEN 7, 13, 17 and 19.
   * - ``wp_wout_emit``, ``wp_wout_phy``
     - 384; 134
     - A ``default`` state, and a write gate that is high when the PHY
       interface leaves the state of line 134.

The good-sector syndrome check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The invariant that a sector reported good has zero syndrome is checked in
every top-level test by two monitors bound to the decoder and the release
(``dv/tb_top/tb_inv_mon.sv``), as the test plan describes. The syndrome is
computed in the bench from the edge list that the bench loaded and the
decoder's final hard decisions, and never comes from the design. The decoder's
UNSAT must be at least that syndrome, because a row with a zero final APP value
is unsatisfied whatever its parity and the decisions do not show such values.
The monitors only sample unit ports.

Functional covergroups
~~~~~~~~~~~~~~~~~~~~~~

The covergroups are in ``dv/tb_top/tb_cover.svh``. They are sampled from the
scoreboard's finished sectors, from the accepted APB transfers at the ports and
from the formatter's gate edges. Each bin is printed once per test
(``tb_top:   cover NAME``) when it is first hit, which is how the report names
the tests that hit it.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Covergroup
     - Bins
     - Sampled when
   * - ``cg_format``
     - zone rate (0.9, 1.5, 2.2 Gb/s) x sector size x target (PR(12321),
       EEPR4)
     - a packet with a codeword (good or not converged) leaves
   * - ``cg_iterations``
     - GLOBAL 1 to 4 x LOCAL 1 to 5
     - the same, except after an edge-list error
   * - ``cg_action``
     - cut, flush, hold, retry
     - TUSER CUT, a flushed packet, an accepted RETRY or RELEASE (a sector
       was held), TUSER RETRY
   * - ``cg_error``
     - no sync, backup sync, thermal asperity, edge-list error, and the
       WFAULT bits EARLY, UNDERRUN, DROP, SHORT and LONG
     - the packet outcome and TUSER bits, UNSAT 4,095 on a not converged
       packet, a WFAULT read over APB with the bit set
   * - ``cg_corner``
     - the five corner cases of the requirements
     - see below

WFAULT bit 5 (EDGE) has no bin in ``cg_error``, so a WFAULT read with EDGE set
is not counted.

The corner bins are defined as follows.

* ``sync_last_window``: the front-end model, which runs in lockstep with the
  device, reports the primary mark on position SYNC_WIN, the last position of
  the search window, and the packet carries neither no sync nor BACKUP.
* ``parity_splits_codeword``: a good packet of a zone with the branch table
  on and a parity block that has coded bits on both sides and starts at a
  systematic index that is not a multiple of BT_LEN. The table is suspended
  over that block and must resume inside the codeword it split. With
  384-bit blocks this needs a period that does not divide 384, so the
  rate-6/8 MTR format never reaches it and ``noiseless_parity_split`` uses
  the rate-8/10 code of ``split.cb``.
* ``interp_skip_window_edge``: the first beat of a detector window (codeword
  beat 128k, k at least 1) leaves the framing unit at least one cycle after
  the last beat of the window before it. The bench reads the beat valid and
  codeword beat index that the top-level monitor samples at the framing
  unit's output. The AGC, the equalizer and the framer are fixed-latency
  pipelines that pass one codeword beat per input beat, so a missing beat
  there is a cycle in which the interpolator gave fewer than four samples
  (the packer queue holds at most three), and the bin shows a skipped sample
  at the window edge.
  The number of samples per cycle is not visible at any monitored boundary,
  and a skip in a cycle that still completes a beat is not counted.
* ``budget_buffer_full``: a not converged packet, not cut, with GLOBAL equal to
  the zone's GBUD, and at least three later read gates raised before its first
  beat, so four sectors were in flight.
* ``retry_zone_change``: RETRY accepted while a read gate later than the held
  sector has bound a zone of another format (size, NB, MB, PPER, edge bank or
  block code).
