// Front-end recovery, baseline and operating-point tests

// Noise added over the codeword of the damaged sector, as a share of the ADC scale
localparam real NEXT_NOISE_SCALE = 0.5;
localparam real NEXT_SNR_DB = 30.0;
localparam int NEXT_SECTORS = 4;
localparam int DC_SECTORS = 32;
localparam int DC_FAILURES_ALLOWED = 2;

// Operating points, the first pilot point of make accuracy at which the zone's floating-point
// chain failed no sector. Zero marks a zone whose pilot was not run, and its test fails.
localparam real OP_SNR_TANH_0G9 = 28.0;
localparam real OP_SNR_TANH_1G5 = 28.0;
localparam real OP_SNR_TANH_2G2 = 28.0;
localparam real OP_SNR_LORENTZ_0G9 = 28.0;
localparam real OP_SNR_LORENTZ_1G5 = 22.0;
localparam real OP_SNR_LORENTZ_2G2 = 24.0;

// A 4 KiB sector with heavy noise over its whole codeword, then clean sectors. The damaged
// sector may fail, and the sector after it must find its primary mark and decode, as must
// every later one.
task automatic test_next_sector_4k();
  tb_zone zone = new();
  tb_sector sectors[NEXT_SECTORS];
  longint last_bit;
  longint first_bit;
  longint codeword_bit;
  if (!zone.load("tests/cases/zones/tanh_2200_4k.zone")) return;
  open_track(zone.rate_gbps, CH_TANH, 1.5, 0, NEXT_SNR_DB, zone.dc_frac, zone.jitter_frac, 0.0,
             0.37, 4100, zone.adc_scale);
  load_code_file("tests/cases/code_4k.code", zone.ebank);
  fw.program_and_commit(zone);

  // Lay out the sectors, then add the noise to the second one's codeword samples
  for (int i = 0; i < NEXT_SECTORS; i++) begin
    sectors[i] = make_sector(zone, $sformatf("next_%0d", i));
    sectors[i].exact = i != 1;
    place_sector(sectors[i]);
    if (i == 1) begin
      last_bit = tb_track_bits() - 64;
      first_bit = last_bit - sectors[i].media_bits;
      codeword_bit = first_bit + zone.pre_len + zone.bak_off + 16;
      tb_track_noise(tb_track_bit_sample(codeword_bit),
                     tb_track_bit_sample(codeword_bit + zone.nb * `WP_Z), NEXT_NOISE_SCALE *
                     zone.adc_scale, 4101);
      $display("tb_top:   noise of %0.1f ADC steps over bits %0d to %0d of the track",
               NEXT_NOISE_SCALE * zone.adc_scale, codeword_bit, codeword_bit + zone.nb * `WP_Z);
    end
  end
  drain(NEXT_SECTORS * 14000 + 40000);

  // The damaged sector's outcome, then the primary mark of every later sector
  foreach (sectors[i]) begin
    if (!sectors[i].seen) continue;
    $display("tb_top:   %s: %s%s", sectors[i].name, outcome_name(
             sectors[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]),
             sectors[i].status_seen[`WP_TU_BACKUP_BIT] ? " from the backup mark" : "");
    if (i >= 2)
      check(!sectors[i].status_seen[`WP_TU_BACKUP_BIT], $sformatf(
            "%s found its primary mark", sectors[i].name));
  end
  check_eq("packets after the damaged sector", scoreboard.done.size(), NEXT_SECTORS);
endtask

// Use case 1's tanh channel at the operating point of the 512-byte zone, with the DC share of
// the channel model. Every sector is checked against the model, and no more than the failures
// expected at a sector failure rate of 1e-2 are allowed.
task automatic test_dc_offset_tanh();
  tb_zone zone = new();
  int failures = 0;
  if (!zone.load("tests/cases/zones/tanh_2200_512.zone")) return;
  check(zone.blc_shift != 0, "the tanh zone turns the baseline loop on");
  check(zone.dc_frac >= 0.1, "the channel carries a DC share of 10% of the noise");
  open_track(zone.rate_gbps, CH_TANH, 1.5, 0, OP_SNR_TANH_2G2, zone.dc_frac, zone.jitter_frac,
             0.0015, 0.61, 4200, zone.adc_scale);
  load_code_file("tests/cases/code_512.code", zone.ebank);
  fw.program_and_commit(zone);
  for (int i = 0; i < DC_SECTORS; i++) send_sector(zone, $sformatf("dc_%0d", i));
  drain(DC_SECTORS * 4000 + 40000);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    bit good = 1;
    if (!sector.seen) continue;
    good = sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_GOOD;
    foreach (sector.data[k]) if (k < sector.data_seen.size() && sector.data_seen[k] !== sector.data[k]) good = 0;
    if (!good) failures++;
  end
  $display("tb_top:   DC offset: %0d of %0d sectors failed at %0.1f dB", failures, DC_SECTORS,
           OP_SNR_TANH_2G2);
  check_eq("packets with the DC offset", scoreboard.done.size(), DC_SECTORS);
  check(failures <= DC_FAILURES_ALLOWED, $sformatf(
        "at most %0d of %0d sectors fail with the DC offset (%0d failed)", DC_FAILURES_ALLOWED,
        DC_SECTORS, failures));
endtask

// Channel asymmetry of the MRA test, as m of y + m * y^2 with y the head signal
localparam real MRA_ASYMMETRY = 0.12;
localparam int MRA_SECTORS = 6;

// Loaded target of the equalizer and detector, near the tanh channel response at density 1.5
localparam int LOADED_TARGET[5] = '{4, 14, 22, 20, 10};
localparam int LOADED_CLEAN = 2;
localparam int LOADED_NOISY = 3;
localparam real LOADED_SNR_DB = 26.0;
localparam int LOADED_EQ_MU = 3;

// Run the model alone over the placed sectors with one MRA, giving its mean square equalizer
// error, its failed sectors and its local iterations
function automatic real mra_plan(tb_zone zone, int setting, output int failed,
                                 output int iterations);
  tb_zone trial = zone.copy();
  int fe[9];
  int binding[9];
  int finished;
  trial.mra = setting;
  tb_plan_reset();
  foreach (formatter.schedule[i])
    void'(tb_plan_gate(formatter.schedule[i].rise_cycle, formatter.schedule[i].fall_cycle));
  trial.fe_words(fe);
  trial.bind_words(binding);
  finished = tb_plan_run(fe, binding, bank_code[trial.ebank], -1, -1, int'(trial.scr_en),
                         int'(trial.scr_seed), trial.user_bits(), trial.lbud, trial.gbud);
  check_eq($sformatf("model alone finished every sector with MRA %0d", setting), finished,
           formatter.schedule.size());
  failed = 0;
  iterations = 0;
  for (int i = 0; i < finished; i++) begin
    if (tb_plan_result(i, PLAN_STATUS) != FE_OK || tb_plan_result(i, PLAN_CONVERGED) != 1)
      failed++;
    iterations += tb_plan_result(i, PLAN_LOCAL);
  end
  return tb_plan_error();
endfunction

// Sectors on the tanh zone file at its operating point through an asymmetric head, read with
// the MRA that cancels the asymmetry. The device must follow the model as in every test, and
// the model alone on the same track must show a larger equalizer error with MRA 0.
task automatic test_mra_tanh();
  tb_zone zone = new();
  int setting;
  int planned_global[MRA_SECTORS];
  int planned_converged[MRA_SECTORS];
  int corrected_failed;
  int corrected_iterations;
  int plain_failed;
  int plain_iterations;
  real corrected_error;
  real plain_error;
  if (!zone.load("tests/cases/zones/tanh_2200_512.zone")) return;

  // The conditioned sample is 4 * ADC scale * y, so MRA = m * 2^12 / ADC scale cancels m
  setting = int'(MRA_ASYMMETRY * 4096.0 / zone.adc_scale);
  zone.mra = setting;
  $display("tb_top:   asymmetry %0.3f at ADC scale %0.2f, MRA %0d", MRA_ASYMMETRY, zone.adc_scale,
           setting);
  open_track(zone.rate_gbps, CH_TANH, 1.5, 0, OP_SNR_TANH_2G2, zone.dc_frac, zone.jitter_frac,
             0.0015, 0.61, 4300, zone.adc_scale, MRA_ASYMMETRY);
  load_code_file("tests/cases/code_512.code", zone.ebank);
  fw.program_and_commit(zone);
  for (int i = 0; i < MRA_SECTORS; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("mra_%0d", i));
    place_sector(sector);
  end

  // Run the model alone with the cancelling MRA and with MRA 0 on the same track
  corrected_error = mra_plan(zone, setting, corrected_failed, corrected_iterations);
  for (int i = 0; i < MRA_SECTORS; i++) begin
    planned_global[i] = tb_plan_result(i, PLAN_GLOBAL);
    planned_converged[i] = tb_plan_result(i, PLAN_CONVERGED);
  end
  plain_error = mra_plan(zone, 0, plain_failed, plain_iterations);
  $display(
      "tb_top:   model alone: MRA %0d gives equalizer error %0.2f (mean square), %0d of %0d sectors failed, %0d local iterations",
      setting, corrected_error, corrected_failed, MRA_SECTORS, corrected_iterations);
  $display(
      "tb_top:   model alone: MRA 0 gives equalizer error %0.2f (mean square), %0d of %0d sectors failed, %0d local iterations",
      plain_error, plain_failed, MRA_SECTORS, plain_iterations);
  drain(MRA_SECTORS * 4000 + 40000);

  // The device decodes as the model alone did with the cancelling MRA
  check_eq("packets on the asymmetric channel", scoreboard.done.size(), MRA_SECTORS);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (!sector.seen || i >= MRA_SECTORS) continue;

    // A sector cut under buffer pressure is replayed with its own counts by the scoreboard
    if (sector.status_seen[`WP_TU_CUT_BIT]) begin
      $display("tb_top:   %s was cut, so the model-alone run does not apply", sector.name);
      continue;
    end
    check_eq($sformatf("%s outcome as the model alone", sector.name),
             sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W],
             planned_converged[i] == 1 ? OUT_GOOD : OUT_NOCONV);
    check_eq($sformatf("%s global iterations as the model alone", sector.name),
             sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], planned_global[i]);
  end
  check(corrected_error >= 0.0 && plain_error > corrected_error, $sformatf(
        "MRA %0d leaves less equalizer error than MRA 0 in the model (%0.2f against %0.2f)",
        setting, corrected_error, plain_error));
endtask

// A loaded five-tap target on the tanh channel with a designed equalizer that LMS adapts,
// noiseless sectors with their data back exactly, then sectors at a moderate noise, all
// against the model
task automatic test_loaded_target();
  tb_zone zone = default_zone(2.2);
  zone.target = LOADED_TARGET;
  $display("tb_top:   loaded target %0d %0d %0d %0d %0d", zone.target[0], zone.target[1],
           zone.target[2], zone.target[3], zone.target[4]);
  design_front_end(zone, CH_TANH, 1.5);

  // Adapt the designed taps toward the loaded target with the zone file's step
  zone.eq_freeze = 0;
  zone.eq_mu = LOADED_EQ_MU;
  open_track(2.2);
  setup_read(zone);
  for (int i = 0; i < LOADED_CLEAN; i++) send_sector(zone, $sformatf("loaded_clean_%0d", i), 1);
  drain(LOADED_CLEAN * 12000 + 20000);

  // Continue on a noisy track
  open_track(2.2, CH_TANH, 1.5, 0, LOADED_SNR_DB, 0.0, 0.0, 0.0015, 0.37, 4400);
  for (int i = 0; i < LOADED_NOISY; i++) send_sector(zone, $sformatf("loaded_noisy_%0d", i));
  drain(LOADED_NOISY * 12000 + 20000);
  check_eq("packets with the loaded target", scoreboard.done.size(), LOADED_CLEAN + LOADED_NOISY);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (!sector.seen) continue;
    $display("tb_top:   %s: %s, G %0d L %0d", sector.name, outcome_name(
             sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]),
             sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
             sector.status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
  end
endtask

// Sync statistic on a zone file at a given noise
task automatic test_sync_file(string path, int kind, real density, real snr_db, int seed_base,
                              int trials);
  tb_zone zone = new();
  string label;
  if (snr_db <= 0.0) begin
    fail($sformatf("no operating point measured for %s", path));
    return;
  end
  if (!zone.load(path)) return;
  label = $sformatf("%s %0.1f Gb/s at %0.1f dB", kind == CH_TANH ? "tanh" : "Lorentzian",
                    zone.rate_gbps, snr_db);
  sync_zone_trials(zone, label, kind, density, snr_db, seed_base, trials);
endtask

// Dispatch the front-end tests
task automatic dispatch_fe(string name, output bit known);
  known = 1;
  case (name)
    "next_sector_4k": test_next_sector_4k();
    "dc_offset_tanh": test_dc_offset_tanh();
    "mra_tanh": test_mra_tanh();
    "loaded_target": test_loaded_target();
    "long_sync_op_tanh_0g9":
    test_sync_file("tests/cases/zones/tanh_0900_512.zone", CH_TANH, 1.5, OP_SNR_TANH_0G9, 30000, 1000);
    "long_sync_op_tanh_1g5":
    test_sync_file("tests/cases/zones/tanh_1500_512.zone", CH_TANH, 1.5, OP_SNR_TANH_1G5, 31000, 1000);
    "long_sync_op_tanh_2g2":
    test_sync_file("tests/cases/zones/tanh_2200_512.zone", CH_TANH, 1.5, OP_SNR_TANH_2G2, 32000, 1000);
    "long_sync_op_lorentz_0g9":
    test_sync_file("tests/cases/zones/lorentz_0900_512.zone", CH_LORENTZ, 2.5, OP_SNR_LORENTZ_0G9,
                   33000, 1000);
    "long_sync_op_lorentz_1g5":
    test_sync_file("tests/cases/zones/lorentz_1500_512.zone", CH_LORENTZ, 2.5, OP_SNR_LORENTZ_1G5,
                   34000, 1000);
    "long_sync_op_lorentz_2g2":
    test_sync_file("tests/cases/zones/lorentz_2200_512.zone", CH_LORENTZ, 2.5, OP_SNR_LORENTZ_2G2,
                   35000, 1000);
    "long_sync_lorentz_0g9_20db":
    test_sync_file("tests/cases/zones/lorentz_0900_512.zone", CH_LORENTZ, 2.5, 20.0, 36000, 1000);
    "long_sync_lorentz_1g5_20db":
    test_sync_file("tests/cases/zones/lorentz_1500_512.zone", CH_LORENTZ, 2.5, 20.0, 37000, 1000);
    "long_sync_lorentz_2g2_20db":
    test_sync_file("tests/cases/zones/lorentz_2200_512.zone", CH_LORENTZ, 2.5, 20.0, 38000, 1000);
    default: known = 0;
  endcase
endtask

// Front-end tests of the selections
function automatic void fe_selection(ref string ci_set[$], ref string more_set[$],
                                     ref string long_set[$]);
  more_set.push_back("next_sector_4k");
  more_set.push_back("dc_offset_tanh");
  ci_set.push_back("mra_tanh");
  ci_set.push_back("loaded_target");
  long_set.push_back("long_sync_op_tanh_0g9");
  long_set.push_back("long_sync_op_tanh_1g5");
  long_set.push_back("long_sync_op_tanh_2g2");
  long_set.push_back("long_sync_op_lorentz_0g9");
  long_set.push_back("long_sync_op_lorentz_1g5");
  long_set.push_back("long_sync_op_lorentz_2g2");
  long_set.push_back("long_sync_lorentz_0g9_20db");
  long_set.push_back("long_sync_lorentz_1g5_20db");
  long_set.push_back("long_sync_lorentz_2g2_20db");
endfunction
