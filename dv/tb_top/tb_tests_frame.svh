// Misframed codeword tests

// White noise over every sector, and the burst over a primary mark, in ADC steps
localparam real MISFRAME_NOISE = 0.3;
localparam real MISFRAME_BURST = 4.0;
localparam int MISFRAME_LATE_SECTORS = 4;
localparam int MISFRAME_RANDOM_SECTORS = 48;

// User data patterns of tb_sector_build that pin the bits a one-bit rotation depends on
localparam int PATTERN_BLOCK_STARTS = 3;
localparam int PATTERN_PAD_EDGES = 4;

// Build a sector, write its primary mark late if asked, place it and add the noise
function automatic tb_sector misframe_place(tb_zone zone, string name, int pattern, int late,
                                            real burst = 0.0, int seed = 0);
  tb_sector sector = make_sector(zone, name, pattern);
  longint last_bit;
  longint first_bit;
  longint mark_bit;
  if (late > 0 &&
      tb_sector_delay_primary(zone.pre_len, int'(zone.sync_pri), zone.bak_off, late) != 0)
    fail($sformatf("%s: the model could not write the primary mark %0d bits late", name, late));
  place_sector(sector);

  // Add noise over the sector, and a burst over the primary mark with the four bits before it
  last_bit = tb_track_bits() - 64;
  first_bit = last_bit - sector.media_bits;
  tb_track_noise(tb_track_bit_sample(first_bit), tb_track_bit_sample(last_bit), MISFRAME_NOISE,
                 seed);
  if (burst > 0.0) begin
    mark_bit = first_bit + zone.pre_len - 4;
    tb_track_noise(tb_track_bit_sample(mark_bit), tb_track_bit_sample(mark_bit + 20), burst,
                   seed + 1);
  end
  return sector;
endfunction

// Every packet reported good must carry the user data that was written
function automatic int misframe_good_checks(int sectors, output int wrong, output int no_sync);
  int good = 0;
  wrong = 0;
  no_sync = 0;
  check_eq("packets of the misframe test", scoreboard.done.size(), sectors);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    int outcome;
    int bad = 0;
    if (!sector.seen) continue;
    outcome = int'(sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    if (outcome == OUT_NOSYNC) no_sync++;
    if (outcome != OUT_GOOD) continue;
    good++;
    foreach (sector.data[k])
    if (k >= sector.data_seen.size() || sector.data_seen[k] !== sector.data[k]) bad++;
    if (bad != 0) wrong++;
    check(bad == 0, $sformatf("%s reported good carries the written data (%0d beats differ)",
                              sector.name, bad));
  end
  return good;
endfunction

// A primary mark written one bit late on the EEPR4 zone file with the 14-block code. The
// codeword read one bit late is the written one rotated inside every block, which the decoder
// would accept, so the backup mark must reject the hit.
task automatic test_misframe_late_mark();
  tb_zone zone = new();
  tb_sector late[$];
  tb_sector clean;
  int sectors = 0;
  int good;
  int wrong;
  int no_sync;
  if (!zone.load("tests/cases/zones/lorentz_2200_512.zone")) return;
  zone.nb = 14;
  zone.mb = 3;
  zone.sync_tol = 2;
  open_track(zone.rate_gbps, CH_LORENTZ, 2.5, 1, 30.0, 0.0, 0.0, 0.0, 0.37, 4500,
             zone.adc_scale);
  load_code_file("tests/cases/code_512_nb14.code", zone.ebank);
  fw.program_and_commit(zone);

  // Send a clean sector, the late marks and another clean sector
  clean = misframe_place(zone, "misframe_settle", 0, 0, 0.0, 4501);
  clean.exact = 1;
  late.push_back(misframe_place(zone, "late_block_starts", PATTERN_BLOCK_STARTS, 1, 0.0, 4502));
  for (int i = 0; i < MISFRAME_LATE_SECTORS; i++)
    late.push_back(misframe_place(zone, $sformatf("late_pad_edges_%0d", i), PATTERN_PAD_EDGES, 1,
                                  0.0, 4510 + 2 * i));
  clean = misframe_place(zone, "misframe_after", 0, 0, 0.0, 4520);
  clean.exact = 1;
  sectors = 2 + late.size();
  foreach (late[i]) late[i].outcomes_allowed = 8'h05;
  drain(sectors * 12000 + 20000);

  // Check that no good packet carries other data and that every late mark was rejected
  good = misframe_good_checks(sectors, wrong, no_sync);
  foreach (late[i]) begin
    if (!late[i].seen) continue;
    $display("tb_top:   %s: %s", late[i].name, outcome_name(
             late[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]));
  end
  $display("tb_top:   misframe: %0d good packets, %0d of them with other data, %0d no sync", good,
           wrong, no_sync);
  check_eq("late marks rejected as no sync", no_sync, late.size());
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_NOSYNC, "NOSYNC for disagreeing marks",
                  32'h1 << `WP_IRQ_NOSYNC);
endtask

// Random marks and SYNC_TOL 5 to 7 on the PR(12321) zone file, with a noise burst over every
// primary mark, so that some primary hits land one bit off. Every sector has its own zone.
task automatic test_misframe_random_marks();
  tb_zone base = new();
  int unsigned state = 32'd4700;
  int good;
  int wrong;
  int no_sync;
  if (!base.load("tests/cases/zones/tanh_2200_512.zone")) return;

  // Run one global iteration, so that the sectors that fail leave before they cut later ones
  base.gbud = 1;
  open_track(base.rate_gbps, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.61, 4700, base.adc_scale);
  load_code_file("tests/cases/code_512.code", base.ebank);
  for (int i = 0; i < MISFRAME_RANDOM_SECTORS; i++) begin
    tb_zone zone = base.copy();
    tb_sector sector;

    // Draw the marks and the tolerance, and start the detector from the backup mark's end
    state = state * 32'd1103515245 + 32'd12345;
    zone.sync_pri = state[31:16];
    state = state * 32'd1103515245 + 32'd12345;
    zone.sync_bak = state[31:16];
    state = state * 32'd1103515245 + 32'd12345;
    zone.sync_tol = 5 + int'(state[31:16] % 3);
    zone.start = int'(zone.sync_bak[3:0]);
    fw.program_and_commit(zone);
    sector = misframe_place(zone, $sformatf("random_marks_%0d", i), PATTERN_PAD_EDGES, 0,
                            MISFRAME_BURST, 4700 + 2 * i);
    $display("tb_top:   %s: marks %04h and %04h, SYNC_TOL %0d", sector.name, zone.sync_pri,
             zone.sync_bak, zone.sync_tol);
    wait_gate_count(i + 1, 40000);
  end
  drain(60000);

  good = misframe_good_checks(MISFRAME_RANDOM_SECTORS, wrong, no_sync);
  $display("tb_top:   random marks: %0d good packets, %0d of them with other data, %0d no sync",
           good, wrong, no_sync);
  check(no_sync > 0, $sformatf("some sector of %0d left as no sync (%0d did)",
                               MISFRAME_RANDOM_SECTORS, no_sync));
endtask

// Dispatch the misframe tests
task automatic dispatch_frame(string name, output bit known);
  known = 1;
  case (name)
    "misframe_late_mark": test_misframe_late_mark();
    "misframe_random_marks": test_misframe_random_marks();
    default: known = 0;
  endcase
endtask

// Misframe tests of the selections
function automatic void frame_selection(ref string ci_set[$], ref string more_set[$]);
  ci_set.push_back("misframe_late_mark");
  more_set.push_back("misframe_random_marks");
endfunction
