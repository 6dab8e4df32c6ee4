// MTR read tests

// Rate-6/8 MTR zone on the 20-block code, with the branch table and precoder
function automatic tb_zone mtr_zone(int book_bank, int pper);
  tb_zone zone = default_zone(2.2);
  zone.nb = 20;
  zone.mb = 4;
  zone.pper = pper;
  zone.bc_en = 1;
  zone.bc_bank = book_bank;
  zone.bc_m = 6;
  zone.bc_n = 8;
  zone.coded = ((4096 + 5) / 6) * 8;
  zone.bt_en = 1;
  zone.bt_bank = 0;
  zone.bt_len = 8;
  zone.pre_en = 1;
  return zone;
endfunction

// Load the MTR code, the branch table and one codebook in each bank
task automatic mtr_load_tables();
  load_code_file("tests/cases/code_mtr.code", 0);
  load_branch_file("tests/cases/mtr_branch.bt", 0);
  load_codebook_file("tests/cases/mtr_a.cb", 0);
  load_codebook_file("tests/cases/mtr_b.cb", 1);
endtask

// Count the parity blocks that have coded bits on both sides
function automatic int mtr_inner_parity(tb_zone zone);
  int systematic = 0;
  int parity = 0;
  int since_parity = 0;
  int inner = 0;
  for (int b = 0; b < zone.nb; b++) begin
    if (systematic < zone.nb - zone.mb && !(zone.pper > 0 && since_parity == zone.pper &&
                                             parity < zone.mb)) begin
      systematic++;
      since_parity++;
    end else begin
      parity++;
      since_parity = 0;
      if (systematic > 0 && systematic * `WP_Z < zone.coded) inner++;
    end
  end
  return inner;
endfunction

// Send sectors of one zone and wait until their gates have risen
task automatic mtr_send(tb_zone zone, string name, int sectors, bit exact);
  int first = formatter.gate_count + formatter.schedule.size();
  for (int i = 0; i < sectors; i++) send_sector(zone, $sformatf("%s_%0d", name, i), exact);
  wait_gate_count(first + sectors, sectors * 12000 + 20000);
endtask

// Noise of the noisy MTR tests, which +mtr_snr=DB overrides
function automatic real mtr_snr(real default_db);
  real snr_db = default_db;
  if ($value$plusargs("mtr_snr=%f", snr_db))
    $display("tb_top:   noise set to %0.1f dB by +mtr_snr", snr_db);
  return snr_db;
endfunction

// Start every MTR test from the same sector seed and clear the checker's
// totals. The seed otherwise carries over from the tests run before in the
// same process, which changes the sectors.
function automatic void mtr_start(int start_seed = 0);
  sector_seed = start_seed;
  wp_mtr_chk_pkg::clear();
endfunction

// Report the branch-table checker's totals and check them
function automatic void mtr_checker_report(string what, int jobs, real decided_share,
                                           int later_passes = 0);
  longint unsigned total = wp_mtr_chk_pkg::bits_decided + wp_mtr_chk_pkg::bits_open;
  real share = total > 0 ? real'(wp_mtr_chk_pkg::bits_decided) / real'(total) : 0.0;
  $display(
      "tb_top:   %s: branch checker ran %0d first passes, %0d constrained steps, %0d decided and %0d zero LLRs, %0d violations",
      what, wp_mtr_chk_pkg::jobs_checked, wp_mtr_chk_pkg::steps_constrained,
      wp_mtr_chk_pkg::bits_decided, wp_mtr_chk_pkg::bits_open, wp_mtr_chk_pkg::violations);
  check(wp_mtr_chk_pkg::jobs_checked >= jobs, $sformatf(
        "%s: branch checker ran on %0d first passes (at least %0d)",
        what,
        wp_mtr_chk_pkg::jobs_checked,
        jobs
        ));
  check(share >= decided_share, $sformatf(
        "%s: %0.2f%% of the checked LLRs decided (at least %0.0f%%)",
        what,
        100.0 * share,
        100.0 * decided_share
        ));
  check_eq($sformatf("%s: branch checker violations", what), wp_mtr_chk_pkg::violations, 0);
  mtr_path_report(what, jobs, later_passes);
endfunction

// Report the decision check of every pass and check it
function automatic void mtr_path_report(string what, int passes, int later_passes);
  $display(
      "tb_top:   %s: decision checker ran %0d passes (%0d later), %0d decisions, %0d violations, %0d label mismatches",
      what, wp_mtr_chk_pkg::passes_checked, wp_mtr_chk_pkg::later_passes_checked,
      wp_mtr_chk_pkg::decisions_checked, wp_mtr_chk_pkg::path_violations,
      wp_mtr_chk_pkg::label_mismatches);
  check(wp_mtr_chk_pkg::passes_checked >= passes && wp_mtr_chk_pkg::later_passes_checked >= later_passes,
        $sformatf(
        "%s: decision checker ran on %0d passes, %0d of them later (at least %0d and %0d)",
        what,
        wp_mtr_chk_pkg::passes_checked,
        wp_mtr_chk_pkg::later_passes_checked,
        passes,
        later_passes
        ));
  check_eq($sformatf("%s: decision checker violations", what), wp_mtr_chk_pkg::path_violations, 0);
  check_eq($sformatf("%s: decisions against first-pass LLR signs", what),
           wp_mtr_chk_pkg::label_mismatches, 0);
  check_eq($sformatf("%s: passes with undecided bits", what), wp_mtr_chk_pkg::path_incomplete, 0);
endfunction

// Measure each packet's release against one codeword per cycle, with TREADY
// always high
function automatic void mtr_release_rate(tb_zone zone);
  int codewords = (zone.user_bits() + zone.bc_m - 1) / zone.bc_m;
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    longint   span;
    if (!sector.seen) continue;
    span = sector.last_cycle - sector.first_cycle + 1;
    $display("tb_top:   %s: 64 beats released in %0d cycles, %0d codewords", sector.name, span,
             codewords);
    check(span <= longint'(codewords), $sformatf(
          "%s released at one codeword per cycle or faster (%0d cycles for %0d codewords)",
          sector.name,
          span,
          codewords
          ));
  end
endfunction

// Clean MTR sectors with each codebook, changing codebook bank between sectors
task automatic test_mtr_clean();
  tb_zone zone_a = mtr_zone(0, 4);
  tb_zone zone_b = mtr_zone(1, 0);
  mtr_start();
  open_track(2.2);
  mtr_load_tables();
  fw.program_and_commit(zone_a);
  mtr_send(zone_a, "book_a", 2, 1);
  fw.program_and_commit(zone_b);
  mtr_send(zone_b, "book_b", 2, 1);
  drain(60000);
  mtr_checker_report("mtr_clean", 4, 0.95);
  mtr_release_rate(zone_a);
endtask

// Noisy MTR sectors with each codebook, checked against the model bit for bit
task automatic test_mtr_noisy(real snr_db, int start_seed = 0);
  tb_zone zone_a = mtr_zone(0, 3);
  tb_zone zone_b = mtr_zone(1, 5);
  int most;
  mtr_start(start_seed);
  open_track(2.2, CH_TANH, 1.5, 0, mtr_snr(snr_db), 0.10, 0.15, 0.0, 0.0, 23);
  mtr_load_tables();
  sink.ready_percent = 80;
  fw.program_and_commit(zone_a);
  mtr_send(zone_a, "noisy_a", 3, 0);
  fw.program_and_commit(zone_b);
  mtr_send(zone_b, "noisy_b", 3, 0);
  drain(150000);
  most = report_iterations("mtr_noisy");
  check(most >= 2, $sformatf("some MTR sector needed several global iterations (most %0d)", most));
  check_cuts("mtr_noisy");
  mtr_checker_report("mtr_noisy", 6, 0.90, 1);
endtask

// The checker fails on a sequence its table forbids. It is given a reference
// table that also forbids runs of three transitions ending at y7, which only
// codebook A writes, while the detector keeps the table of the documents.
task automatic test_mtr_checker_catch();
  tb_zone zone_a = mtr_zone(0, 4);
  tb_zone zone_b = mtr_zone(1, 4);
  int handle;
  int caught;
  mtr_start();
  open_track(2.2);
  mtr_load_tables();
  handle = bank_branch[0];
  for (int p = 0; p < `WP_BT_POS; p++)
    wp_mtr_chk_pkg::reference_enable[0][p] = p < 8 ? 32'(wp_dpi_branch_word(handle, p)) : 32'h0;
  wp_mtr_chk_pkg::reference_enable[0][0] &= 32'(wp_dpi_branch_word(handle, 3));
  wp_mtr_chk_pkg::reference_valid[0] = 1;

  // Codebook A against the narrower reference, as an expected failure
  $display("tb_top:   codebook A sectors against a reference table that forbids their y7 runs");
  wp_mtr_chk_pkg::expect_violations = 1;
  fw.program_and_commit(zone_a);
  mtr_send(zone_a, "catch_a", 2, 1);
  drain(40000);
  caught = wp_mtr_chk_pkg::violations;
  $display(
      "tb_top:   branch checker found %0d violations in %0d of %0d first passes, %0d constrained steps, %0d decided and %0d zero LLRs",
      caught, wp_mtr_chk_pkg::violating_jobs, wp_mtr_chk_pkg::jobs_checked,
      wp_mtr_chk_pkg::steps_constrained, wp_mtr_chk_pkg::bits_decided, wp_mtr_chk_pkg::bits_open);
  check(
      wp_mtr_chk_pkg::jobs_checked >= 2 && wp_mtr_chk_pkg::violating_jobs == wp_mtr_chk_pkg::jobs_checked,
      $sformatf(
      "the checker fails every codebook A first pass against the narrower table (%0d of %0d)",
      wp_mtr_chk_pkg::violating_jobs,
      wp_mtr_chk_pkg::jobs_checked
      ));
  $display("tb_top:   decision checker found %0d violations in %0d of %0d passes",
           wp_mtr_chk_pkg::path_violations, wp_mtr_chk_pkg::path_violating_jobs,
           wp_mtr_chk_pkg::passes_checked);
  check(
      wp_mtr_chk_pkg::passes_checked >= 2 && wp_mtr_chk_pkg::path_violating_jobs == wp_mtr_chk_pkg::passes_checked,
      $sformatf(
      "the decision checker fails every codebook A pass against the narrower table (%0d of %0d)",
      wp_mtr_chk_pkg::path_violating_jobs,
      wp_mtr_chk_pkg::passes_checked
      ));

  // Codebook B obeys the narrower table, so nothing may be reported
  $display("tb_top:   codebook B sectors against the same reference table");
  wp_mtr_chk_pkg::expect_violations = 0;
  wp_mtr_chk_pkg::clear();
  fw.program_and_commit(zone_b);
  mtr_send(zone_b, "pass_b", 2, 1);
  drain(40000);
  mtr_checker_report("codebook B, narrower table", 2, 0.95);

  // Codebook A against the loaded table
  $display("tb_top:   codebook A sectors against the loaded table");
  wp_mtr_chk_pkg::release_reference();
  wp_mtr_chk_pkg::clear();
  fw.program_and_commit(zone_a);
  mtr_send(zone_a, "pass_a", 2, 1);
  drain(40000);
  mtr_checker_report("codebook A, loaded table", 2, 0.95);
endtask

// Many noisy sectors across window seams, with parity blocks between codewords
task automatic test_long_mtr_noisy();
  tb_zone zone_a = mtr_zone(0, 1);
  tb_zone zone_b = mtr_zone(1, 2);
  int most;
  mtr_start();
  check(mtr_inner_parity(zone_a) == 4 && mtr_inner_parity(zone_b) == 4, $sformatf(
        "every parity block sits between coded bits (%0d and %0d of 4)",
        mtr_inner_parity(
            zone_a
        ),
        mtr_inner_parity(
            zone_b
        )
        ));
  open_track(2.2, CH_TANH, 1.5, 0, mtr_snr(22.0), 0.10, 0.15, 0.0, 0.0, 41);
  mtr_load_tables();
  sink.ready_percent = 80;
  for (int round = 0; round < 3; round++) begin
    fw.program_and_commit(zone_a);
    mtr_send(zone_a, $sformatf("long_a%0d", round), 4, 0);
    fw.program_and_commit(zone_b);
    mtr_send(zone_b, $sformatf("long_b%0d", round), 4, 0);
  end
  drain(300000);
  most = report_iterations("long_mtr_noisy");
  check_cuts("long_mtr_noisy");
  mtr_checker_report("long_mtr_noisy", 24, 0.90);
endtask

// The 25 dB run from the sector seeds it inherits when other tests run before
// it in one process without a reset of the seed, each run after a device reset
localparam int MTR_INHERITED_SEEDS[8] = '{4, 6, 10, 16, 24, 36, 52, 76};

task automatic test_long_mtr_noisy_25db_seeds();
  foreach (MTR_INHERITED_SEEDS[i]) begin
    int failed_before = checks_failed;
    if (i > 0) hard_reset();
    $display("tb_top:   mtr_noisy_25db from sector seed %0d", MTR_INHERITED_SEEDS[i]);
    test_mtr_noisy(25.0, MTR_INHERITED_SEEDS[i]);
    $display("tb_top:   mtr_noisy_25db from sector seed %0d: %0d checks failed",
             MTR_INHERITED_SEEDS[i], checks_failed - failed_before);
  end
endtask

// A long noisy MTR run with several global iterations per sector. Each 20-block
// pass has 15 windows and so 14 seams.
task automatic test_long_mtr_seams();
  tb_zone zone_a = mtr_zone(0, 3);
  tb_zone zone_b = mtr_zone(1, 5);
  int most;
  int several = 0;
  mtr_start(200);
  open_track(2.2, CH_TANH, 1.5, 0, mtr_snr(21.0), 0.10, 0.15, 0.0, 0.0, 57);
  mtr_load_tables();
  sink.ready_percent = 80;
  for (int round = 0; round < 4; round++) begin
    fw.program_and_commit(zone_a);
    mtr_send(zone_a, $sformatf("seams_a%0d", round), 3, 0);
    fw.program_and_commit(zone_b);
    mtr_send(zone_b, $sformatf("seams_b%0d", round), 3, 0);
  end
  drain(400000);
  most = report_iterations("long_mtr_seams");
  foreach (scoreboard.done[i])
  if (scoreboard.done[i].seen && scoreboard.done[i].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W] >= 2)
    several++;
  $display("tb_top:   long_mtr_seams: %0d sectors with several global iterations, %0d passes over %0d seams",
           several, wp_mtr_chk_pkg::passes_checked, 14 * wp_mtr_chk_pkg::passes_checked);
  check(several >= 4, $sformatf("at least 4 sectors needed several global iterations (%0d)", several));
  check_cuts("long_mtr_seams");
  mtr_checker_report("long_mtr_seams", 24, 0.90, 12);
endtask

// A long noisy run with the EEPR4 target on the Lorentzian 4 KiB zone file,
// whose branch table enables every branch. Each 96-block pass has 72 windows.
// At lower SNR the front end loses the sync of the sectors after a noisy one,
// and at this SNR sectors decode in one global iteration, so media bits are
// flipped to give the later passes a strong a priori that is often wrong.
task automatic test_long_eepr4_seams();
  tb_zone zone = new();
  real snr_db = 26.0;
  int flips = 150;
  int most;
  int several = 0;
  if (!zone.load("tests/cases/zones/lorentz_2200_4k.zone")) begin
    fail("Lorentzian zone file did not load");
    return;
  end
  void'($value$plusargs("eepr4_snr=%f", snr_db));
  void'($value$plusargs("eepr4_flips=%d", flips));
  mtr_start(300);
  open_track(zone.rate_gbps, CH_LORENTZ, 2.5, 0, snr_db, zone.dc_frac, zone.jitter_frac, 0.0, 0.0,
             61, zone.adc_scale);
  tb_track_skip(UC1_LEAD_BITS, 1, 5);
  setup_read(zone);
  for (int i = 0; i < 8; i++) send_damaged(zone, $sformatf("eepr4_%0d", i), flips);
  drain(8 * 60000 + 80000);
  most = report_iterations("long_eepr4_seams");
  foreach (scoreboard.done[i])
  if (scoreboard.done[i].seen && scoreboard.done[i].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W] >= 2)
    several++;
  $display("tb_top:   long_eepr4_seams at %0.1f dB, %0d flips: %0d sectors with several global iterations, %0d passes over %0d seams",
           snr_db, flips, several, wp_mtr_chk_pkg::passes_checked, 71 * wp_mtr_chk_pkg::passes_checked);
  check(several >= 4, $sformatf("at least 4 sectors needed several global iterations (%0d)", several));
  check_cuts("long_eepr4_seams");
  mtr_path_report("long_eepr4_seams", 8, 10);
endtask

// MTR tests by name
task automatic dispatch_mtr(string name, output bit known);
  known = 1;
  case (name)
    "mtr_clean": test_mtr_clean();
    "mtr_noisy": test_mtr_noisy(21.0);
    "mtr_noisy_25db": test_mtr_noisy(25.0);
    "mtr_checker_catch": test_mtr_checker_catch();
    "long_mtr_noisy": test_long_mtr_noisy();
    "long_mtr_noisy_25db_seeds": test_long_mtr_noisy_25db_seeds();
    "long_mtr_seams": test_long_mtr_seams();
    "long_eepr4_seams": test_long_eepr4_seams();
    default: known = 0;
  endcase
endtask

// MTR tests of the CI, default and long selections
function automatic void mtr_selection(ref string ci_set[$], ref string all_set[$],
                                      ref string long_set[$]);
  all_set.push_back("mtr_clean");
  all_set.push_back("mtr_noisy");
  all_set.push_back("mtr_noisy_25db");
  all_set.push_back("mtr_checker_catch");
  long_set.push_back("long_mtr_noisy");
  long_set.push_back("long_mtr_noisy_25db_seeds");
  long_set.push_back("long_mtr_seams");
  long_set.push_back("long_eepr4_seams");
endfunction
