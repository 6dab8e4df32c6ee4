// Sync statistic on the tanh zones

// Run sync trials on a loaded zone and count the marks found at their first opportunity
task automatic sync_zone_trials(tb_zone zone, string label, int kind, real density, real snr_db,
                                int seed_base, int trials);
  int first = 0;
  int gate_cycles = int'($ceil(440.0 * 0.6 / zone.rate_gbps));
  real phase;
  real offset;
  $display("tb_top:   sync %s: %0d trials at %0.1f dB, gate %0d cycles", label, trials, snr_db,
           gate_cycles);
  load_code_file("tests/cases/code_512.code", zone.ebank);
  for (int t = 0; t < trials; t++) begin
    tb_sector sector;
    phase  = real'($urandom_range(999)) / 1000.0;
    offset = (t % 2 == 0) ? 0.003 : -0.003;
    open_track(zone.rate_gbps, kind, density, 0, snr_db, zone.dc_frac, zone.jitter_frac, offset,
               phase, seed_base + t, zone.adc_scale);
    if (t == 0) fw.program_and_commit(zone);
    sector = make_sector(zone, $sformatf("sync_trial_%0d", t));
    place_sector(sector);

    // End the gate soon after the backup mark has passed
    sector.fall_cycle = sector.rise_cycle + gate_cycles;
    sector.outcomes_allowed = 8'h0C;
    drain(6000);
    if (sector.seen && sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_TRUNC &&
        !sector.status_seen[`WP_TU_BACKUP_BIT])
      first++;
    else
      $display("tb_top:   sync miss on %s in trial %0d: phase %0.3f, offset %0.2f%%, %s%s", label,
               t, phase, 100.0 * offset, sector.seen ? outcome_name(
               sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]) : "no packet",
               sector.seen && sector.status_seen[`WP_TU_BACKUP_BIT] ? " from the backup" : "");
    if (t % 100 == 99) $display("tb_top:   sync %s: %0d trials, %0d first", label, t + 1, first);
    scoreboard.done.delete();
  end
  $display("tb_top:   sync %s: mark found at its first opportunity in %0d of %0d trials (%0.1f%%)",
           label, first, trials, 100.0 * real'(first) / real'(trials));
  check(first * 100 >= trials * 99, $sformatf("sync mark found first in at least 99%% of trials on %s",
                                              label));
endtask

// Use case 2 on a committed tanh zone file with its own noise mix
task automatic test_sync_tanh(string path, real snr_db, int trials);
  tb_zone zone = new();
  string label;
  if (!zone.load(path)) return;
  label = $sformatf("tanh %0.1f Gb/s at %0.0f dB", zone.rate_gbps, snr_db);
  sync_zone_trials(zone, label, CH_TANH, 1.5, snr_db, snr_db < 25.0 ? 20000 : 28000, trials);
endtask

// Dispatch the sync tests
task automatic dispatch_sync(string name, output bit known);
  known = 1;
  case (name)
    "long_sync_tanh_0g9_20db": test_sync_tanh("tests/cases/zones/tanh_0900_512.zone", 20.0, 1000);
    "long_sync_tanh_1g5_20db": test_sync_tanh("tests/cases/zones/tanh_1500_512.zone", 20.0, 1000);
    "long_sync_tanh_2g2_20db": test_sync_tanh("tests/cases/zones/tanh_2200_512.zone", 20.0, 1000);
    "long_sync_tanh_0g9": test_sync_tanh("tests/cases/zones/tanh_0900_512.zone", 28.0, 1000);
    "long_sync_tanh_1g5": test_sync_tanh("tests/cases/zones/tanh_1500_512.zone", 28.0, 1000);
    "long_sync_tanh_2g2": test_sync_tanh("tests/cases/zones/tanh_2200_512.zone", 28.0, 1000);
    default: known = 0;
  endcase
endtask

// Sync tests of the long selection
function automatic void sync_selection(ref string long_set[$]);
  long_set.push_back("long_sync_tanh_0g9_20db");
  long_set.push_back("long_sync_tanh_1g5_20db");
  long_set.push_back("long_sync_tanh_2g2_20db");
  long_set.push_back("long_sync_tanh_0g9");
  long_set.push_back("long_sync_tanh_1g5");
  long_set.push_back("long_sync_tanh_2g2");
endfunction
