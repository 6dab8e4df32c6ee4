// Use case 1 under full load and at the operating point

// Full load: every normal sector is damaged so that it needs all five local
// iterations of its one global iteration, and every eighth sector carries an
// asperity of 9 times the settled level plus written-in errors and needs four
// global iterations. The seeds and the hard sectors' flip counts come from
// uc1_search with +uc1_flip_edge=64, which runs the model alone over this layout.
localparam int UC1F_SECTORS = 16;
localparam int UC1F_FLIPS = 75;
localparam int UC1F_SEED_BASE = 3000;
localparam int UC1F_HARD_BASE = 9000;
localparam real UC1F_HARD_ASPERITY = 9.0;
int uc1f_hard_flips[2] = '{27, 31};
real uc1f_hard_asperity = UC1F_HARD_ASPERITY;
int uc1f_seed[UC1F_SECTORS] = '{
    3001, 3105, 3204, 9098, 3421, 3503, 3605, 3705,
    3804, 3900, 4002, 10065, 4219, 4300, 4404, 4504
};

// Operating point: the SNR at which the floating-point chain reaches a sector
// failure rate of 1e-2 on this channel (verification chapter, Fixed-point loss).
// The model decodes every sector of this track there, so the test steps the
// noise up by 1 dB until the model fails a sector.
localparam int UC1P_SECTORS = 24;
localparam real UC1P_SNR_DB = 28.0;
localparam real UC1P_SNR_LOWEST = 18.0;
localparam int UC1P_TRACK_SEED = 11;
localparam int UC1P_SEED_BASE = 500;

// Sector plan of a use case 1 track
class uc1_layout;
  int seed[$];
  int flips[$];
  bit hard[$];
  real snr_db;
  int track_seed;

  function automatic void add(int sector_seed, int damage, bit is_hard);
    seed.push_back(sector_seed);
    flips.push_back(damage);
    hard.push_back(is_hard);
  endfunction

  function automatic void drop_last();
    void'(seed.pop_back());
    void'(flips.pop_back());
    void'(hard.pop_back());
  endfunction

  function automatic int size();
    return seed.size();
  endfunction
endclass

// Open the channel and skip the lead stretch before the first sector
task automatic uc1_open(tb_zone zone, uc1_layout layout);
  open_track(zone.rate_gbps, CH_TANH, 1.5, 0, layout.snr_db, zone.dc_frac, zone.jitter_frac, 0.0,
             0.0, layout.track_seed, zone.adc_scale);
  tb_track_skip(UC1_LEAD_BITS, 1, 3);
endtask

// Lay the planned sectors on the track after the lead stretch
function automatic void uc1_place(tb_zone zone, uc1_layout layout);
  formatter.schedule.delete();
  for (int i = 0; i < layout.size(); i++) begin
    tb_sector sector;
    sector_seed = layout.seed[i] - 1;
    sector = make_sector(zone, $sformatf("%s_%0d", layout.hard[i] ? "hard" : "uc1", i));
    if (layout.flips[i] > 0) damage_sector(zone, layout.flips[i], layout.seed[i]);
    place_sector(sector, GAP_CYCLES, 0, layout.hard[i] ? uc1f_hard_asperity : 0.0);
  end
endfunction

// Run the model alone over the laid-out track; returns the sectors it finished
function automatic int uc1_plan(tb_zone zone);
  int fe[9];
  int binding[9];
  tb_plan_reset();
  foreach (formatter.schedule[i])
    void'(tb_plan_gate(formatter.schedule[i].rise_cycle, formatter.schedule[i].fall_cycle));
  zone.fe_words(fe);
  zone.bind_words(binding);
  return tb_plan_run(fe, binding, bank_code[zone.ebank], -1, -1, int'(zone.scr_en),
                     int'(zone.scr_seed), zone.user_bits(), zone.lbud, zone.gbud);
endfunction

// Does the model decode sector i as the full-load plan needs
function automatic bit uc1_full_target(tb_zone zone, uc1_layout layout, int i);
  int glob = tb_plan_result(i, PLAN_GLOBAL);
  int loc = tb_plan_result(i, PLAN_LOCAL);
  bit converged = tb_plan_result(i, PLAN_CONVERGED) == 1;
  if (tb_plan_result(i, PLAN_STATUS) != FE_OK || !converged) return 0;
  return layout.hard[i] ? glob == 4 : (glob == 1 && loc == zone.lbud);
endfunction

// Full-load target, or with plain set the target of long_use_case_1
function automatic bit uc1_search_target(tb_zone zone, uc1_layout layout, int i, bit plain);
  if (!plain || layout.hard[i]) return uc1_full_target(zone, layout, i);
  return tb_plan_result(i, PLAN_STATUS) == FE_OK && tb_plan_result(i, PLAN_CONVERGED) == 1 &&
      tb_plan_result(i, PLAN_GLOBAL) == 1;
endfunction

function automatic string uc1_plan_line(int i);
  return $sformatf("front end %0d, G %0d L %0d%s", tb_plan_result(i, PLAN_STATUS),
                   tb_plan_result(i, PLAN_GLOBAL), tb_plan_result(i, PLAN_LOCAL),
                   tb_plan_result(i, PLAN_CONVERGED) == 1 ? "" : $sformatf(
                   " not converged, %0d unsatisfied", tb_plan_result(i, PLAN_UNSAT)));
endfunction

function automatic tb_zone uc1_zone();
  tb_zone zone = new();
  if (!zone.load("tests/cases/zones/tanh_2200_4k.zone")) begin
    fail("use case 1 zone file did not load");
    return null;
  end
  return zone;
endfunction

// Take other full-load seeds, given as a comma-separated list, when a change
// of the model or zone file moves the plan
function automatic void uc1_full_seeds_plusarg();
  string list;
  int start = 0;
  int index = 0;
  if (!$value$plusargs("uc1_full_seeds=%s", list)) return;
  for (int i = 0; i <= list.len() && index < UC1F_SECTORS; i++) begin
    if (i == list.len() || list[i] == ",") begin
      uc1f_seed[index] = list.substr(start, i - 1).atoi();
      index++;
      start = i + 1;
    end
  end
  $display("tb_top:   use case 1 full-load seeds from +uc1_full_seeds: %0d given", index);
endfunction

// Take another damage of the hard sectors, in flipped bits and asperity level
function automatic void uc1_hard_flips_plusarg();
  void'(uc1_flips_plusarg(uc1f_hard_flips));
  if ($value$plusargs("uc1_hard_asperity=%f", uc1f_hard_asperity))
    $display("tb_top:   use case 1 hard sectors with asperity %0.1f from +uc1_hard_asperity",
             uc1f_hard_asperity);
endfunction

function automatic uc1_layout uc1_full_layout();
  uc1_layout layout = new();
  uc1_full_seeds_plusarg();
  uc1_hard_flips_plusarg();
  layout.snr_db = UC1_SNR_DB;
  layout.track_seed = UC1_TRACK_SEED;
  for (int i = 0; i < UC1F_SECTORS; i++)
    layout.add(uc1f_seed[i], uc1_hard(i) ? uc1f_hard_flips[i/8] : UC1F_FLIPS, uc1_hard(i));
  return layout;
endfunction

// Plan the track with one more sector and tell whether the model decodes it
// and whether it meets the target of the search
task automatic uc1_trial(tb_zone zone, uc1_layout layout, int seed, int damage, bit plain,
                         output bit decoded, output bit on_target);
  int i = layout.size();
  bit finished;
  layout.add(seed, damage, uc1_hard(i));
  uc1_open(zone, layout);
  uc1_place(zone, layout);
  finished = uc1_plan(zone) == layout.size();
  decoded = finished && tb_plan_result(i, PLAN_STATUS) == FE_OK &&
      tb_plan_result(i, PLAN_CONVERGED) == 1;
  on_target = finished && uc1_search_target(zone, layout, i, plain);
  $display("tb_top:   search sector %0d seed %0d, %0d flips: %s%s", i, seed, damage,
           finished ? uc1_plan_line(i) : "front end lost a sector", on_target ? ", on target" : "");
  layout.drop_last();
endtask

// Find by bisection the largest count of written-in errors up to most with
// which the model still decodes hard sector i, and whether it then needs four
// global iterations. A larger count keeps the flips of every smaller one,
// because the flips are drawn in order from the seed, so the decoding load
// grows with the count. Near the edge a single flip can add a global
// iteration, so a fixed count with only the seed to choose rarely gives four.
task automatic uc1_flip_edge(tb_zone zone, uc1_layout layout, int seed, int most, bit plain,
                             output int flips, output bit found);
  int good;
  int bad;
  bit decoded;
  bit on_target;
  bit good_on_target;
  found = 0;
  flips = 0;

  // Both ends of the range first
  uc1_trial(zone, layout, seed, 0, plain, decoded, good_on_target);
  if (!decoded) return;
  good = 0;
  uc1_trial(zone, layout, seed, most, plain, decoded, on_target);
  if (decoded) return;
  bad = most;

  // Halve the range between a decoded and a failed count
  while (bad - good > 1) begin
    int middle = (good + bad) / 2;
    uc1_trial(zone, layout, seed, middle, plain, decoded, on_target);
    if (decoded) begin
      good = middle;
      good_on_target = on_target;
    end else begin
      bad = middle;
    end
  end
  flips = good;
  found = good_on_target;
endtask

// Pick the full-load seeds one sector at a time, each with the sectors before
// it in place, because the front end carries its state from sector to sector.
// With +uc1_plain the search keeps the undamaged sectors of long_use_case_1
// and looks for its hard-sector seeds only. With +uc1_flip_edge=N it gives a
// hard sector the written-in errors, up to N, at the edge of what the model
// decodes (see uc1_flip_edge). With +uc1_survey it tries every trial of the
// last sector and prints how often each outcome came up. This is a tool run
// (+test=uc1_search), not part of any selection.
task automatic test_uc1_search();
  tb_zone zone = uc1_zone();
  uc1_layout layout = new();
  int flips = UC1F_FLIPS;
  int trials = 400;
  int first_trial = 0;
  int sectors = UC1F_SECTORS;
  int edge_most = 0;
  bit plain = $test$plusargs("uc1_plain");
  bit survey = $test$plusargs("uc1_survey");
  int hard_flips[2];
  int tally[9];
  int failed = 0;
  int taken = 0;
  string seeds = "";
  string damage = "";
  if (zone == null) return;
  if (plain) hard_flips = uc1_hard_flips;
  else hard_flips = uc1f_hard_flips;
  if (plain) begin
    flips = 0;
    uc1f_hard_asperity = UC1_ASPERITY;
  end
  void'($value$plusargs("uc1_flips=%d", flips));
  void'($value$plusargs("uc1_trials=%d", trials));
  void'($value$plusargs("uc1_sectors=%d", sectors));
  void'($value$plusargs("uc1_first_trial=%d", first_trial));
  void'($value$plusargs("uc1_flip_edge=%d", edge_most));
  uc1_full_seeds_plusarg();
  uc1_hard_flips_plusarg();
  if ($test$plusargs("uc1_hard_flips=")) hard_flips = uc1f_hard_flips;
  layout.snr_db = UC1_SNR_DB;
  layout.track_seed = UC1_TRACK_SEED;
  uc1_open(zone, layout);
  load_code_file("tests/cases/code_4k.code", zone.ebank);
  for (int i = 0; i < sectors; i++) begin
    bit found = 0;
    int sector_trials = plain && !uc1_hard(i) ? 1 : trials;
    int damage_taken = 0;
    for (int t = 0; t < sector_trials && !found; t++) begin
      int seed;
      int sector_damage = uc1_hard(i) ? hard_flips[i/8] : flips;
      bit decoded = 0;
      int trial = t == 0 ? 0 : t + first_trial;
      if (uc1_hard(i)) begin
        seed = UC1F_HARD_BASE + 1000 * (i / 8) + trial;
        if (trial == 0) seed = plain ? uc1_hard_seed[i/8] : uc1f_seed[i];
      end else begin
        seed = UC1F_SEED_BASE + 100 * i + trial;
        if (trial == 0) seed = plain ? UC1_SEED_BASE + i + 1 : uc1f_seed[i];
      end
      if (uc1_hard(i) && edge_most > 0) begin
        uc1_flip_edge(zone, layout, seed, edge_most, plain, sector_damage, found);
        decoded = found;
      end else begin
        uc1_trial(zone, layout, seed, sector_damage, plain, decoded, found);
      end

      // Keep trying on the surveyed sector, and tally its outcomes
      if (survey && i == sectors - 1) begin
        if (!decoded) failed++;
        else if (tb_plan_result(i, PLAN_GLOBAL) < 9) tally[tb_plan_result(i, PLAN_GLOBAL)]++;
        if (found) taken++;
        found = 0;
      end
      if (found) begin
        layout.add(seed, sector_damage, uc1_hard(i));
        damage_taken = sector_damage;
        $display("tb_top:   search sector %0d takes seed %0d with %0d flips", i, seed,
                 sector_damage);
      end
    end
    if (survey && i == sectors - 1) begin
      $display("tb_top:   survey sector %0d over %0d trials: G 1 %0d, G 2 %0d, G 3 %0d, G 4 %0d, not converged or lost %0d, on target %0d",
               i, sector_trials, tally[1], tally[2], tally[3], tally[4], failed, taken);
      check(tally[1] + tally[2] + tally[3] + tally[4] + failed == sector_trials,
            "survey placed every outcome");
      return;
    end
    check(found, $sformatf("search found a seed for sector %0d in %0d trials", i, sector_trials));
    if (!found) return;
    seeds = {seeds, $sformatf(" %0d", layout.seed[i])};
    if (uc1_hard(i)) damage = {damage, $sformatf(" %0d", damage_taken)};
  end
  $display("tb_top:   use case 1 %s seeds:%s, hard-sector flips:%s", plain ? "plain" : "full-load",
           seeds, damage);
endtask

// Play a laid-out use case 1 track through the device
task automatic uc1_device_run(tb_zone zone, string what, output longint cycles);
  longint start;
  longint first_rise = formatter.schedule[0].rise_cycle;
  longint last_rise = formatter.schedule[formatter.schedule.size()-1].rise_cycle;
  int sectors = formatter.schedule.size();
  setup_read(zone);
  check(formatter.gate_count == 0, $sformatf("%s zone committed before the first gate", what));
  start = bus.cycle;
  drain(sectors * 12000 + 80000);
  cycles = bus.cycle - start;
  $display("tb_top:   %s: gates every %0.0f cycles", what,
           real'(last_rise - first_rise) / real'(sectors - 1));
  void'(report_iterations(what));
  check_eq($sformatf("%s packets", what), scoreboard.done.size(), sectors);
  foreach (scoreboard.done[i])
  check_eq($sformatf("%s packet %0d in gate order", what, i), scoreboard.done[i].index, i);
endtask

// Use case 1 with every sector at its full iteration load
task automatic test_long_use_case_1_full();
  tb_zone zone = uc1_zone();
  uc1_layout layout;
  longint cycles;
  bit planned = 1;
  if (zone == null) return;
  layout = uc1_full_layout();
  uc1_open(zone, layout);
  load_code_file("tests/cases/code_4k.code", zone.ebank);
  uc1_place(zone, layout);

  // The model must decode every sector with the planned load
  check_eq("model finished every planned sector", uc1_plan(zone), layout.size());
  for (int i = 0; i < layout.size(); i++) begin
    $display("tb_top:   model alone: %s %s", formatter.schedule[i].name, uc1_plan_line(i));
    if (!uc1_full_target(zone, layout, i)) planned = 0;
  end
  check(planned, "model decodes normal sectors in G 1 L 5 and hard sectors in G 4");

  uc1_device_run(zone, "use case 1 full load", cycles);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    bit is_hard = sector.name.substr(0, 3) == "hard";
    if (!sector.seen) continue;
    check_eq($sformatf("%s outcome", sector.name), sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W],
             OUT_GOOD);
    check_eq($sformatf("%s global iterations", sector.name),
             sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], is_hard ? 4 : 1);
    if (!is_hard)
      check_eq($sformatf("%s local iterations", sector.name),
               sector.status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], zone.lbud);
    check(!sector.status_seen[`WP_TU_CUT_BIT], $sformatf("%s not cut", sector.name));
  end
  uc1_report_hard(10105.0);
  report_utilization(cycles);
  check_cuts("use case 1 full load");
  check_eq("no cut action in use case 1 full load", u_dut.u_tb_top_mon.cut_cycles.size(), 0);
  check_eq("no overrun in use case 1 full load", count_outcome(OUT_OVERRUN), 0);
endtask

// Use case 1 at the operating point, where some sectors fail
task automatic test_long_use_case_1_op();
  tb_zone zone = uc1_zone();
  uc1_layout layout = new();
  longint cycles;
  int failing = 0;
  int track_seed = UC1P_TRACK_SEED;
  if (zone == null) return;
  void'($value$plusargs("uc1_track_seed=%d", track_seed));
  layout.snr_db = UC1P_SNR_DB;
  layout.track_seed = track_seed;
  for (int i = 0; i < UC1P_SECTORS; i++) layout.add(UC1P_SEED_BASE + i, 0, 0);
  uc1_open(zone, layout);
  load_code_file("tests/cases/code_4k.code", zone.ebank);

  // Lower the SNR until the model alone fails some sector
  while (failing == 0 && layout.snr_db >= UC1P_SNR_LOWEST) begin
    uc1_open(zone, layout);
    uc1_place(zone, layout);
    check_eq($sformatf("model finished every planned sector at %0.1f dB", layout.snr_db),
             uc1_plan(zone), layout.size());
    for (int i = 0; i < layout.size(); i++)
    if (tb_plan_result(i, PLAN_STATUS) != FE_OK || tb_plan_result(i, PLAN_CONVERGED) != 1)
      failing++;
    $display("tb_top:   use case 1 at %0.1f dB: model fails %0d of %0d sectors", layout.snr_db,
             failing, layout.size());
    if (failing == 0) layout.snr_db -= 1.0;
  end
  for (int i = 0; i < layout.size(); i++)
    $display("tb_top:   model alone: %s %s", formatter.schedule[i].name, uc1_plan_line(i));
  check(failing > 0, $sformatf("model fails %0d of %0d sectors at %0.1f dB (at least one)",
                               failing, layout.size(), layout.snr_db));

  // Failed sectors leave once and flagged, and the rest decode as the model did
  uc1_device_run(zone, "use case 1 operating point", cycles);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    int index = int'(sector.index);
    int outcome;
    if (!sector.seen || index >= layout.size()) continue;
    outcome = int'(sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    if (tb_plan_result(index, PLAN_STATUS) != FE_OK) continue;
    if (tb_plan_result(index, PLAN_CONVERGED) != 1) begin
      check(outcome == OUT_NOCONV, $sformatf("%s leaves flagged not converged (%s)", sector.name,
                                             outcome_name(outcome)));
      continue;
    end
    check_eq($sformatf("%s outcome", sector.name), outcome, OUT_GOOD);
    check_eq($sformatf("%s global iterations as planned", sector.name),
             sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], tb_plan_result(index, PLAN_GLOBAL));
    check(!sector.status_seen[`WP_TU_CUT_BIT], $sformatf("%s not cut", sector.name));
  end
  $display("tb_top:   use case 1 at %0.1f dB: %0d of %0d sectors failed (model %0d)",
           layout.snr_db, count_outcome(OUT_NOCONV), scoreboard.done.size(), failing);
  report_utilization(cycles);
  check_cuts("use case 1 operating point");
  check_eq("no overrun at the operating point", count_outcome(OUT_OVERRUN), 0);
endtask
