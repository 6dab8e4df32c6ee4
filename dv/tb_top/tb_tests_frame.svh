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
// backup mark must reject the hit, so that the sector ends at once as no sync.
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

// Misframe writers of the bench and their reports
import "DPI-C" function int tb_sector_zero_block_starts(int bits);
import "DPI-C" function int tb_sector_late_backup(int bits);
import "DPI-C" function int tb_sector_late_primary(int bits);
import "DPI-C" function int tb_sector_keep();
import "DPI-C" function int tb_record_offset(
  int id,
  int kept_id,
  int g0,
  int g1,
  int g2,
  int g3,
  int g4
);
import "DPI-C" function void tb_seen_beat(
  int i,
  longint data
);
import "DPI-C" function int tb_seen_rotation(
  int kept_id,
  output int blocks,
  output int worst
);

// Defects of the misframed-codeword inputs, and the seeds and sectors of each test
localparam int DEFECT_NONE = 0;
localparam int DEFECT_LATE_BACKUP = 1;
localparam int DEFECT_LATE_PRIMARY = 2;
localparam int MISFRAME_SEEDS = 4;
localparam int MISFRAME_RANDOM_DATA = 4;
localparam int REC_HIT_K = 7;
localparam int NO_OFFSET = -100;

// Zone of the misframed-codeword inputs: the EEPR4 zone file at 2.2 Gb/s, or another zone file,
// on the 14-block code, with the marks and framing fields of those inputs
function automatic tb_zone misframe_zone(string path = "tests/cases/zones/lorentz_2200_512.zone");
  tb_zone zone = new();
  if (!zone.load(path)) return null;
  zone.size4k = 0;
  zone.nb = 14;
  zone.mb = 3;
  zone.pper = 0;
  zone.coded = 4096;
  zone.bc_en = 0;
  zone.pre_en = 0;
  zone.scr_en = 1;
  zone.pre_len = 128;
  zone.sync_tol = 2;
  zone.sync_win = 125;
  zone.bak_off = 40;
  zone.sync_pri = 16'hF9D3;
  zone.sync_bak = 16'h3754;
  zone.start = int'(zone.sync_bak[3:0]);
  return zone;
endfunction

// Open the noiseless Lorentzian track, load the code and commit the zone
task automatic misframe_setup(tb_zone zone, int seed);
  open_track(zone.rate_gbps, CH_LORENTZ, 2.5, 1, 30.0, 0.0, 0.0, 0.0, 0.37, seed,
             zone.adc_scale);
  load_code_file("tests/cases/code_512_nb14.code", zone.ebank);
  fw.program_and_commit(zone);
endtask

// Build a sector, pin the first coded bits of its systematic blocks, write its defect, keep a
// copy for the report, place it and add white noise over it
function automatic tb_sector misframe_write(tb_zone zone, string name, int defect, int bits,
                                            int pinned, int seed, ref int kept[$]);
  tb_sector sector = make_sector(zone, name);
  longint last_bit;
  longint first_bit;
  int result = 0;
  if (pinned > 0 && tb_sector_zero_block_starts(pinned) != 0)
    fail($sformatf("%s: the bench could not pin %0d bits of every systematic block", name,
                   pinned));
  foreach (sector.data[i]) sector.data[i] = tb_user_beat(i);
  if (defect == DEFECT_LATE_BACKUP) result = tb_sector_late_backup(bits);
  if (defect == DEFECT_LATE_PRIMARY) result = tb_sector_late_primary(bits);
  if (result != 0)
    fail($sformatf("%s: the bench could not write its mark %0d bits late", name, bits));
  kept.push_back(tb_sector_keep());
  place_sector(sector);
  last_bit = tb_track_bits() - 64;
  first_bit = last_bit - sector.media_bits;
  tb_track_noise(tb_track_bit_sample(first_bit), tb_track_bit_sample(last_bit), MISFRAME_NOISE,
                 seed);
  return sector;
endfunction

// Print where the mark hit, the outcome and flags of every sector, and how the data of a good
// packet differ from the data written
function automatic void misframe_report(tb_sector sectors[$], int kept[$]);
  foreach (sectors[i]) begin
    tb_sector sector = sectors[i];
    tb_zone zone = sector.zone;
    logic [`WP_TUSER_W-1:0] user = sector.status_seen;
    int outcome;
    int k;
    int offset;
    int first = -1;
    int differ = 0;
    int rotation;
    int blocks;
    int worst;
    string hit;
    string mark = "primary";
    string flags = "";
    if (!sector.seen) begin
      $display("tb_top:   %s: no packet", sector.name);
      continue;
    end

    // Mark and framing offset from the front-end model
    outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    k = (sector.record >= 0) ? tb_record_field(sector.record, REC_HIT_K) : -1;
    if (k >= 0 && tb_record_field(sector.record, REC_BACKUP) == 1) mark = "backup";
    if (k < 0) hit = "no mark hit";
    else hit = $sformatf("%s mark hit at k %0d", mark, k);
    offset = (k < 0) ? NO_OFFSET : tb_record_offset(sector.record, kept[i], zone.target[0],
                                                    zone.target[1], zone.target[2],
                                                    zone.target[3], zone.target[4]);
    if (offset == 0) hit = {hit, ", framed in place"};
    else if (offset > 0 && offset != NO_OFFSET)
      hit = $sformatf("%s, framed %0d bits late", hit, offset);
    else if (offset != NO_OFFSET) hit = $sformatf("%s, framed %0d bits early", hit, -offset);
    if (user[`WP_TU_BACKUP_BIT]) flags = {flags, ", BACKUP"};
    if (user[`WP_TU_CUT_BIT]) flags = {flags, ", CUT"};
    $display("tb_top:   %s: %s; %s, G %0d L %0d unsat %0d%s", sector.name, hit,
             outcome_name(outcome), user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
             user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W], flags);
    if (outcome != OUT_GOOD) continue;

    // Data of a good packet against the data written
    foreach (sector.data[b]) begin
      if (b < sector.data_seen.size() && sector.data_seen[b] === sector.data[b]) continue;
      if (first < 0) first = b;
      differ++;
    end
    if (differ == 0) continue;
    foreach (sector.data_seen[b]) tb_seen_beat(b, longint'(sector.data_seen[b]));
    rotation = tb_seen_rotation(kept[i], blocks, worst);
    $display("tb_top:     %0d of %0d beats differ from beat %0d on", differ, sector.data.size(),
             first);
    $display("tb_top:     %0d of %0d systematic blocks decided are the written block rotated %s",
             blocks, zone.nb - zone.mb, $sformatf("by %0d bits with at most %0d bits wrong",
                                                  rotation, worst));
  end
endfunction

// The first input of the misframed-codeword report: the primary mark written as preamble and
// the backup mark one bit late, so that its last bit takes the place of codeword bit 0. Four
// sectors carry data whose first coded bit of every systematic block is 0, and four carry random
// data. None may leave good, and a clean sector before and after must return its data.
task automatic test_misframe_backup_late();
  tb_zone zone = misframe_zone();
  tb_sector sectors[$];
  int kept[$];
  int good;
  int wrong;
  int no_sync;
  if (zone == null) return;
  misframe_setup(zone, 4800);

  // Send a clean sector, the late backup marks and another clean sector
  sectors.push_back(misframe_write(zone, "backup_late_settle", DEFECT_NONE, 0, 0, 4801, kept));
  for (int i = 0; i < MISFRAME_SEEDS; i++)
    sectors.push_back(misframe_write(zone, $sformatf("backup_late_pinned_%0d", i),
                                     DEFECT_LATE_BACKUP, 1, 1, 4810 + 2 * i, kept));
  for (int i = 0; i < MISFRAME_RANDOM_DATA; i++)
    sectors.push_back(misframe_write(zone, $sformatf("backup_late_random_%0d", i),
                                     DEFECT_LATE_BACKUP, 1, 0, 4830 + 2 * i, kept));
  sectors.push_back(misframe_write(zone, "backup_late_after", DEFECT_NONE, 0, 0, 4850, kept));
  sectors[0].exact = 1;
  sectors[$].exact = 1;
  for (int i = 1; i < sectors.size() - 1; i++)
    sectors[i].outcomes_allowed = (8'h1 << OUT_NOCONV) | (8'h1 << OUT_NOSYNC);
  drain(sectors.size() * 12000 + 20000);

  // Report every sector and check that no good packet carries other data
  misframe_report(sectors, kept);
  good = misframe_good_checks(sectors.size(), wrong, no_sync);
  $display("tb_top:   backup late: %0d good packets, %0d of them with other data, %0d no sync",
           good, wrong, no_sync);
  check_eq("good packets, the clean sectors only", good, 2);
endtask

// The second input of the misframed-codeword report: the primary mark written three bits late,
// over the first three gap bits, with the gap, the backup mark and the codeword in place. The
// data give every systematic block three coded 0 bits at its start. None may leave good, and a
// clean sector before and after must return its data.
task automatic test_misframe_primary_late3();
  tb_zone zone = misframe_zone();
  tb_sector sectors[$];
  int kept[$];
  int good;
  int wrong;
  int no_sync;
  if (zone == null) return;
  misframe_setup(zone, 4900);

  // Send a clean sector, the late primary marks and another clean sector
  sectors.push_back(misframe_write(zone, "primary_late3_settle", DEFECT_NONE, 0, 0, 4901, kept));
  for (int i = 0; i < MISFRAME_SEEDS; i++)
    sectors.push_back(misframe_write(zone, $sformatf("primary_late3_pinned_%0d", i),
                                     DEFECT_LATE_PRIMARY, 3, 3, 4910 + 2 * i, kept));
  sectors.push_back(misframe_write(zone, "primary_late3_after", DEFECT_NONE, 0, 0, 4930, kept));
  sectors[0].exact = 1;
  sectors[$].exact = 1;
  for (int i = 1; i < sectors.size() - 1; i++)
    sectors[i].outcomes_allowed = (8'h1 << OUT_NOCONV) | (8'h1 << OUT_NOSYNC);
  drain(sectors.size() * 12000 + 20000);

  // Report every sector and check that no good packet carries other data
  misframe_report(sectors, kept);
  good = misframe_good_checks(sectors.size(), wrong, no_sync);
  $display("tb_top:   primary late: %0d good packets, %0d of them with other data, %0d no sync",
           good, wrong, no_sync);
  check_eq("good packets, the clean sectors only", good, 2);
endtask

// Dispatch the misframe tests
task automatic dispatch_frame(string name, output bit known);
  known = 1;
  case (name)
    "misframe_late_mark": test_misframe_late_mark();
    "misframe_random_marks": test_misframe_random_marks();
    "misframe_backup_late": test_misframe_backup_late();
    "misframe_primary_late3": test_misframe_primary_late3();
    default: known = 0;
  endcase
endtask

// Misframe tests of the selections
function automatic void frame_selection(ref string ci_set[$], ref string more_set[$]);
  ci_set.push_back("misframe_late_mark");
  ci_set.push_back("misframe_backup_late");
  ci_set.push_back("misframe_primary_late3");
  more_set.push_back("misframe_random_marks");
endfunction
