// Read-path tests

// Load the zone's code and make the zone active at the next gate
task automatic setup_read(tb_zone zone);
  if (bank_code[zone.ebank] < 0 || zone.nb != code_nb[zone.ebank])
    load_code_file(zone.size4k ? "tests/cases/code_4k.code" : "tests/cases/code_512.code",
                   zone.ebank);
  fw.program_and_commit(zone);
endtask

// Send clean sectors and expect the written data back
task automatic clean_run(real rate_gbps, bit size4k, int sectors, int kind = CH_TANH);
  tb_zone zone = size4k ? zone_4k(rate_gbps) : default_zone(rate_gbps);
  if (kind == CH_LORENTZ) zone.target = '{12, 24, 0, -24, -12};
  open_track(rate_gbps, kind, kind == CH_TANH ? 1.5 : 2.5);
  setup_read(zone);
  for (int i = 0; i < sectors; i++) send_sector(zone, $sformatf("clean_%0d", i), 1);
  drain(sectors * (size4k ? 60000 : 12000) + 20000);
endtask

task automatic test_clean_2g2_512();
  clean_run(2.2, 0, 2);
endtask

task automatic test_clean_2g2_4k();
  clean_run(2.2, 1, 1);
endtask

task automatic test_clean_1g5_512();
  clean_run(1.5, 0, 1);
endtask

task automatic test_clean_0g9_512();
  clean_run(0.9, 0, 1);
endtask

task automatic test_long_clean_0g9_4k();
  clean_run(0.9, 1, 2);
endtask

task automatic test_long_clean_1g5_4k();
  clean_run(1.5, 1, 2);
endtask

task automatic test_long_clean_eepr4();
  clean_run(1.5, 0, 4, CH_LORENTZ);
endtask

// Change zones between sectors through the shadow set
task automatic test_zone_change();
  tb_zone zone_512 = default_zone(2.2);
  tb_zone zone_big = zone_4k(2.2);
  zone_big.ebank = 1;
  open_track(2.2);
  load_code_file("tests/cases/code_512.code", 0);
  load_code_file("tests/cases/code_4k.code", 1);
  for (int i = 0; i < 4; i++) begin
    tb_zone zone = (i % 2 == 0) ? zone_512 : zone_big;
    fw.program_and_commit(zone);
    send_sector(zone, $sformatf("zone_%s_%0d", zone.size4k ? "4k" : "512", i), 1);
    wait_gate_count(i + 1, 80000);
  end
  drain(200000);
endtask

// Flip media bits of the codeword so that decoding needs more iterations
function automatic void damage_sector(tb_zone zone, int flips, int seed);
  int offset = zone.pre_len + zone.bak_off + 16;
  int n = zone.nb * `WP_Z;
  int state = seed;
  for (int i = 0; i < flips; i++) begin
    state = state * 1103515245 + 12345;
    tb_sector_flip(offset + int'((state >>> 8) & 32'h7FFF_FFFF) % n);
  end
endfunction

function automatic void send_damaged(tb_zone zone, string name, int flips);
  tb_sector sector = make_sector(zone, name);
  damage_sector(zone, flips, sector_seed);
  place_sector(sector);
endfunction

// A cancel of a sector that left as truncated ends its pass and is no cut
function automatic bit truncation_cancel(int index);
  int seq;
  if (index >= u_dut.u_tb_top_mon.cut_seq.size()) return 0;
  if (u_dut.u_tb_top_mon.cut_in_decode[index]) return 0;
  seq = u_dut.u_tb_top_mon.cut_seq[index];
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (sector.seen && int'(sector.seq) == seq &&
        sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_TRUNC &&
        !sector.status_seen[`WP_TU_CUT_BIT])
      return 1;
  end
  return 0;
endfunction

// Cuts happen only under buffer pressure
function automatic void check_cuts(string what);
  int cuts = 0;
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (!sector.seen || !sector.status_seen[`WP_TU_CUT_BIT]) continue;
    cuts++;
  end
  foreach (u_dut.u_tb_top_mon.cut_cycles[i]) begin
    longint at = u_dut.u_tb_top_mon.cut_cycles[i];
    bit lead_before = 0;
    if (u_dut.u_tb_top_mon.cut_cycles.size() == u_dut.u_tb_top_mon.cut_seq.size() &&
        truncation_cancel(i)) begin
      $display("tb_top:   %s: cancel at cycle %0d ends the pass of truncated sector seq %0d",
               what, at, u_dut.u_tb_top_mon.cut_seq[i]);
      continue;
    end
    foreach (u_dut.u_tb_top_mon.lead_cycles[j]) begin
      longint lead = u_dut.u_tb_top_mon.lead_cycles[j];
      if (lead <= at && at - lead <= 8) lead_before = 1;
    end
    check(lead_before, $sformatf("%s: cut action at cycle %0d follows a lead point", what, at));
    check(in_flight_at(at) >= `WP_SLOTS, $sformatf(
          "%s: %0d sectors in flight at the cut of cycle %0d", what, in_flight_at(at), at));
  end
  $display("tb_top:   %s: %0d cut sectors, %0d cut actions", what, cuts,
           u_dut.u_tb_top_mon.cut_cycles.size());
  check_cut_accounting(what, cuts);
endfunction

// Match every cut sector with its cut. A sector cut in a detector pass has one
// det_cancel and one cut in a decode has one rising dec_stop, while a sector
// cut as it waits for the decoder has no action at all (scheduler chapter,
// Cut). Such a sector must have waited at a lead point, and its packet must
// carry the decisions of its last decode.
function automatic void check_cut_accounting(string what, int cuts);
  int cancels = 0;
  int stops = 0;
  int waiting = 0;
  int unmatched = 0;
  int truncations = 0;
  foreach (u_dut.u_tb_top_mon.cut_seq[i]) begin
    int seq = u_dut.u_tb_top_mon.cut_seq[i];
    bit found = 0;
    if (truncation_cancel(i)) begin
      truncations++;
      continue;
    end
    foreach (scoreboard.done[j]) begin
      tb_sector sector = scoreboard.done[j];
      if (sector.seen && int'(sector.seq) == seq && sector.status_seen[`WP_TU_CUT_BIT]) found = 1;
    end
    if (!found) unmatched++;
    check(found, $sformatf("%s: cut action %0d acts on sector seq %0d, which leaves with the cut bit",
                           what, i, seq));
  end
  foreach (scoreboard.done[j]) begin
    tb_sector sector = scoreboard.done[j];
    int actions = 0;
    int in_decode = 0;
    if (!sector.seen || !sector.status_seen[`WP_TU_CUT_BIT]) continue;
    foreach (u_dut.u_tb_top_mon.cut_seq[i]) begin
      if (u_dut.u_tb_top_mon.cut_seq[i] != int'(sector.seq)) continue;
      actions++;
      if (u_dut.u_tb_top_mon.cut_in_decode[i]) in_decode++;
    end
    check(actions <= 1, $sformatf("%s: %s has %0d cut actions (at most one)", what, sector.name,
                                  actions));
    if (actions > 0) begin
      if (in_decode > 0) stops++;
      else cancels++;
      continue;
    end

    // Cut with no action: it waited for the decoder at a lead point
    begin
      bit lead_waiting = 0;
      int glob = int'(sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
      int decodes = u_dut.u_tb_top_mon.decodes_started.exists(int'(sector.seq)) ?
          u_dut.u_tb_top_mon.decodes_started[int'(sector.seq)] : 0;
      foreach (u_dut.u_tb_top_mon.lead_waiting_seq[i])
      if (u_dut.u_tb_top_mon.lead_waiting_seq[i] == int'(sector.seq)) lead_waiting = 1;
      waiting++;
      $display("tb_top:   %s: %s cut while it waited for the decoder, G %0d after %0d decodes",
               what, sector.name, glob, decodes);
      check(lead_waiting, $sformatf("%s: %s, cut with no action, waited for the decoder at a lead point",
                                    what, sector.name));
      check(glob == decodes, $sformatf(
            "%s: %s, cut while waiting, reports its %0d decodes as G %0d", what, sector.name,
            decodes, glob));
    end
  end
  $display("tb_top:   %s: cut sectors %0d = %0d in a detector pass + %0d in a decode + %0d waiting for the decoder",
           what, cuts, cancels, stops, waiting);
  check_eq($sformatf("%s: cut sectors against their cuts", what), cuts, cancels + stops + waiting);
  check_eq($sformatf("%s: cut actions against the sectors they cut", what),
           u_dut.u_tb_top_mon.cut_cycles.size(), cancels + stops + unmatched + truncations);
endfunction

// Sectors with a codeword whose packet had not started at a device cycle
function automatic int in_flight_at(longint at);
  int count = 0;
  longint bus_cycle = at + reset_cycle;
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (sector.gate_cycle <= bus_cycle && sector.first_cycle > bus_cycle && tb_record_field(
            sector.record, REC_STATUS
        ) == FE_OK)
      count++;
  end
  return count;
endfunction

// Use case 1: back-to-back 4 KiB sectors on the outer zone with a hard sector every eighth.
// The SNR, the asperity, and the hard sectors' seeds and written-in errors were chosen by
// running the model alone over this track, and the test repeats that model run before the
// first gate.
localparam int UC1_SECTORS = 16;
localparam real UC1_SNR_DB = 32.0;
localparam int UC1_TRACK_SEED = 11;
localparam int UC1_SEED_BASE = 100;
localparam real UC1_ASPERITY = 6.0;
localparam int UC1_LEAD_BITS = 20000;
int uc1_hard_seed[2] = '{9003, 10197};
int uc1_hard_flips[2] = '{9, 41};

function automatic bit uc1_hard(int i);
  return i % 8 == 3;
endfunction

// Take the written-in errors of the two hard sectors, one count for both or one each
function automatic bit uc1_flips_plusarg(inout int flips[2]);
  string text;
  if (!$value$plusargs("uc1_hard_flips=%s", text)) return 0;
  if ($sscanf(text, "%d,%d", flips[0], flips[1]) == 1) flips[1] = flips[0];
  $display("tb_top:   use case 1 hard sectors with %0d and %0d flips from +uc1_hard_flips",
           flips[0], flips[1]);
  return 1;
endfunction

task automatic test_long_use_case_1();
  tb_zone zone = new();
  real sector_time = 10105.0;
  longint start;
  longint first_rise;
  longint last_rise;
  string seeds;
  real hard_asperity = UC1_ASPERITY;
  if (!zone.load("tests/cases/zones/tanh_2200_4k.zone")) return;

  // Take other hard-sector seeds when the model no longer decodes the committed ones as planned
  if ($value$plusargs("uc1_hard_seeds=%s", seeds) &&
      $sscanf(seeds, "%d,%d", uc1_hard_seed[0], uc1_hard_seed[1]) == 2)
    $display("tb_top:   use case 1 hard sector seeds %0d and %0d", uc1_hard_seed[0],
             uc1_hard_seed[1]);
  void'(uc1_flips_plusarg(uc1_hard_flips));
  if ($value$plusargs("uc1_hard_asperity=%f", hard_asperity))
    $display("tb_top:   use case 1 hard sectors with asperity %0.1f from +uc1_hard_asperity",
             hard_asperity);
  open_track(zone.rate_gbps, CH_TANH, 1.5, 0, UC1_SNR_DB, zone.dc_frac, zone.jitter_frac, 0.0, 0.0,
             UC1_TRACK_SEED, zone.adc_scale);

  // Load the code, then lay out the whole track before the first gate. The load ends well
  // inside the lead stretch, so the layout does not depend on how long it takes.
  tb_track_skip(UC1_LEAD_BITS, 1, 3);
  load_code_file("tests/cases/code_4k.code", zone.ebank);
  for (int i = 0; i < UC1_SECTORS; i++) begin
    tb_sector sector;
    sector_seed = uc1_hard(i) ? uc1_hard_seed[i/8] - 1 : UC1_SEED_BASE + i;
    sector = make_sector(zone, $sformatf("%s_%0d", uc1_hard(i) ? "hard" : "uc1", i));
    if (uc1_hard(i) && uc1_hard_flips[i/8] > 0)
      damage_sector(zone, uc1_hard_flips[i/8], uc1_hard_seed[i/8]);
    place_sector(sector, GAP_CYCLES, 0, uc1_hard(i) ? hard_asperity : 0.0);
  end
  first_rise = formatter.schedule[0].rise_cycle;
  last_rise  = formatter.schedule[UC1_SECTORS-1].rise_cycle;
  uc1_model_plan(zone);

  // Program the zone, then read the track
  setup_read(zone);
  check(formatter.gate_count == 0, "use case 1 zone committed before the first gate");
  start = bus.cycle;
  drain(UC1_SECTORS * 12000 + 80000);
  $display("tb_top:   use case 1: gates every %0.0f cycles (sector time %0.0f)",
           real'(last_rise - first_rise) / real'(UC1_SECTORS - 1), sector_time);
  void'(report_iterations("use case 1"));

  // Every sector decoded as the model did, hard sectors in four global iterations
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    int glob;
    if (!sector.seen) continue;
    glob = int'(sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
    check_eq($sformatf("%s outcome", sector.name), sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W],
             OUT_GOOD);
    check_eq($sformatf("%s global iterations", sector.name), glob,
             sector.name.substr(0, 3) == "hard" ? 4 : 1);
    check(!sector.status_seen[`WP_TU_CUT_BIT], $sformatf("%s not cut", sector.name));
  end
  check_eq("use case 1 packets", scoreboard.done.size(), UC1_SECTORS);
  uc1_report_hard(sector_time);
  report_utilization(bus.cycle - start);
  check_cuts("use case 1");
  check_eq("no cut action in use case 1", u_dut.u_tb_top_mon.cut_cycles.size(), 0);
  check_eq("no overrun in use case 1", count_outcome(OUT_OVERRUN), 0);
endtask

// Run the model alone over the laid-out track and check the plan of the test
function automatic void uc1_model_plan(tb_zone zone);
  int fe[9];
  int binding[9];
  int finished;
  tb_plan_reset();
  foreach (formatter.schedule[i])
    void'(tb_plan_gate(formatter.schedule[i].rise_cycle, formatter.schedule[i].fall_cycle));
  zone.fe_words(fe);
  zone.bind_words(binding);
  finished = tb_plan_run(fe, binding, wp_dpi_code_open("tests/cases/code_4k.code"), -1, -1,
                         int'(zone.scr_en), int'(zone.scr_seed), zone.user_bits(), zone.lbud,
                         zone.gbud);
  check_eq("model finished every planned sector", finished, UC1_SECTORS);
  foreach (formatter.schedule[i]) begin
    int glob = tb_plan_result(i, PLAN_GLOBAL);
    int loc = tb_plan_result(i, PLAN_LOCAL);
    bit converged = tb_plan_result(i, PLAN_CONVERGED) == 1;
    $display("tb_top:   model alone: %s front end %0d, G %0d L %0d%s", formatter.schedule[i].name,
             tb_plan_result(i, PLAN_STATUS), glob, loc, converged ? "" : " not converged");
    check(tb_plan_result(i, PLAN_STATUS) == FE_OK && converged &&
          glob == (uc1_hard(i) ? 4 : 1) && loc <= zone.lbud, $sformatf(
          "model decodes %s in %0d global iterations", formatter.schedule[i].name,
          uc1_hard(i) ? 4 : 1));
  end
endfunction

// Print each hard sector's finish against the lead pulse of its third follower. A cut can take
// the hard sector there if its first two followers still wait for the decoder, because the
// third then takes the last working slot.
function automatic void uc1_report_hard(real sector_time);
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    int follower = int'(sector.index) + 3;
    real release_start;
    real finish;
    real deadline = -1.0;
    if (!sector.seen || sector.name.substr(0, 3) != "hard") continue;
    release_start = real'(sector.first_cycle - sector.gate_cycle) / sector_time;
    finish = real'(sector.last_cycle - sector.gate_cycle) / sector_time;
    if (follower < u_dut.u_tb_top_mon.lead_cycles.size())
      deadline = real'(u_dut.u_tb_top_mon.lead_cycles[follower] + reset_cycle - sector.gate_cycle) /
          sector_time;
    $display("tb_top:   DR-9 %s: G %0d, release starts %0.2f T and ends %0.2f T after its gate, third follower's lead pulse at %0.2f T",
             sector.name, sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], release_start, finish,
             deadline);
    check(deadline > 0.0, $sformatf("%s has a third follower with a lead pulse", sector.name));
  end
endfunction

task automatic report_utilization(longint cycles);
  real detector = real'(u_dut.u_tb_top_mon.llr_words) * 32.0 / (real'(`WP_ENGINES) * real'(cycles));
  real decoder = real'(u_dut.u_tb_top_mon.decode_cycles) / real'(cycles);
  $display("tb_top:   detector utilization %0.1f%%, decoder utilization %0.1f%% over %0d cycles",
           100.0 * detector, 100.0 * decoder, cycles);
endtask

// Force cuts with hard 512-byte sectors back to back
task automatic test_cut_pressure();
  tb_zone zone = default_zone(2.2);
  zone.gbud = 7;
  zone.lbud = 15;
  zone.lead = 300;
  open_track(2.2);
  setup_read(zone);
  for (int i = 0; i < 12; i++) send_damaged(zone, $sformatf("pressure_%0d", i), hard_flips * 2);
  drain(400000);
  check_cuts("cut under pressure");
  check(u_dut.u_tb_top_mon.decode_cuts > 0, "a cut acted during a decode");
  check(u_dut.u_tb_top_mon.cancel_cuts > 0, "a cut acted during a detector pass");
endtask

// A sector that never converges
task automatic test_never_converge();
  tb_zone   zone = default_zone(2.2);
  tb_sector sector;
  zone.gbud = 2;
  zone.lbud = 3;
  open_track(2.2);
  setup_read(zone);
  sector = make_sector(zone, "hopeless");
  damage_sector(zone, 1200, 77);
  sector.outcomes_allowed = 8'h02;
  place_sector(sector);
  send_sector(zone, "after_hopeless", 1);
  drain(100000);
  if (sector.seen) begin
    check_eq("hopeless G at budget", sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], 2);
    check_eq("hopeless L at budget", sector.status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], 3);
    check(sector.status_seen[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W] != 0, "hopeless unsatisfied checks");
  end
endtask

// A thermal asperity in the middle of a sector
task automatic test_thermal_asperity();
  tb_zone   zone = default_zone(2.2);
  tb_sector sector;
  zone.ta_thr = 30;
  zone.ta_ext = 16;

  // Keep the signal below the highest threshold the field can hold
  open_track(2.2, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.0, 1, 12.0);
  setup_read(zone);
  sector = make_sector(zone, "asperity");
  place_sector(sector, GAP_CYCLES, 0, 1.5);
  send_sector(zone, "after_asperity", 1);
  drain(100000);
  if (sector.seen) check(sector.status_seen[`WP_TU_TA_BIT], "TA flag set for the asperity sector");
endtask

// A missed primary mark found by the backup, and no mark at all
task automatic test_sync_marks();
  tb_zone zone = default_zone(2.2);
  tb_sector sector;
  int primary = zone.pre_len;
  int backup = zone.pre_len + zone.bak_off;
  open_track(2.2);
  setup_read(zone);

  // Damage the primary beyond the tolerance
  sector = make_sector(zone, "backup_only");
  for (int i = 0; i < 6; i++) tb_sector_flip(primary + 2 * i);
  sector.exact = 1;
  place_sector(sector);

  // Damage both marks
  sector = make_sector(zone, "no_mark");
  for (int i = 0; i < 6; i++) begin
    tb_sector_flip(primary + 2 * i);
    tb_sector_flip(backup + 2 * i);
  end
  sector.outcomes_allowed = 8'h04;
  place_sector(sector);
  send_sector(zone, "after_marks", 1);
  drain(100000);
  foreach (scoreboard.done[i]) begin
    if (scoreboard.done[i].name == "backup_only")
      check(scoreboard.done[i].status_seen[`WP_TU_BACKUP_BIT], "backup flag for a missed primary");
  end
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_NOSYNC, "NOSYNC interrupt",
                  32'h1 << `WP_IRQ_NOSYNC);
endtask

// Play one track from reset: a sector to settle the gain, then the measured one
task automatic mark_window_run(tb_zone zone, string name, bit found, output tb_sector sector);
  hard_reset();
  open_track(2.2, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.0, 5);
  sector_seed = 500;
  fw.program_and_commit(zone);
  send_sector(zone, {name, "_settle"}, 1);
  sector = make_sector(zone, name);
  sector.exact = found;
  if (!found) sector.outcomes_allowed = 8'h04;
  place_sector(sector);
  drain(40000);
endtask

// The primary mark on the last position of its window
task automatic test_mark_last_window();
  tb_zone zone = default_zone(2.2);
  tb_zone tight;
  tb_sector sector;
  int k;
  load_code_file("tests/cases/code_512.code", 0);

  // Measure where the mark ends with the default window
  mark_window_run(zone, "window_probe", 1, sector);
  k = tb_record_field(sector.record, REC_PRIMARY_K);
  $display("tb_top:   primary mark ends %0d positions after qualification (SYNC_WIN %0d)", k,
           zone.sync_win);
  check(k >= 1 && k <= zone.sync_win, "primary mark found inside the default window by the model");

  // Replay the same track from reset with the window ending on the mark
  tight = zone.copy();
  tight.sync_win = k;
  mark_window_run(tight, "window_last", 1, sector);
  check_eq("model finds the primary mark on the last window position", tb_record_field(
           sector.record, REC_PRIMARY_K), k);
  if (sector.seen)
    check(!sector.status_seen[`WP_TU_BACKUP_BIT], "primary mark used on the last position");
  else fail("no packet for the sector with the mark on the last position");

  // One position less leaves both marks outside their windows
  tight.sync_win = k - 1;
  mark_window_run(tight, "window_short", 0, sector);
  check_eq("model finds no mark with the window one position short", tb_record_field(
           sector.record, REC_STATUS), FE_NOSYNC);
endtask

// The read gate dropped in the middle of a sector
task automatic test_gate_drop();
  tb_zone   zone = default_zone(2.2);
  tb_sector sector;
  open_track(2.2);
  setup_read(zone);
  sector = make_sector(zone, "dropped");
  place_sector(sector);
  sector.fall_cycle = (sector.rise_cycle + sector.fall_cycle) / 2;
  sector.outcomes_allowed = 8'h08;
  send_sector(zone, "after_drop", 1);
  drain(60000);
endtask

// Long backpressure gives overruns that still leave in order
task automatic test_overrun();
  tb_zone zone = default_zone(2.2);
  int first_gate;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_OVERRUN);
  sink.stall_from  = bus.cycle;
  sink.stall_until = bus.cycle + 30000;
  for (int i = 0; i < 15; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("backlog_%0d", i));
    sector.outcomes_allowed = 8'h13;
    place_sector(sector);
  end
  drain(200000);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_OVERRUN, "OVERRUN interrupt",
                  32'h1 << `WP_IRQ_OVERRUN);
  first_gate = 0;
  foreach (scoreboard.done[i]) begin
    if (scoreboard.done[i].seen &&
        scoreboard.done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_OVERRUN)
      first_gate++;
  end
  check(first_gate > 0, $sformatf("long backpressure gave overruns (%0d)", first_gate));
endtask

// Retry hold, a retry with new tuning and a release
task automatic test_retry_hold();
  tb_zone zone = default_zone(2.2);
  tb_zone retry = default_zone(2.2);
  tb_sector held;
  tb_sector released;
  logic [31:0] status;
  zone.gbud  = 1;
  zone.lbud  = 2;
  retry.gbud = 4;
  retry.lbud = 10;
  retry.pmem = 48;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  fw.program_retry(retry);

  // Hold a failing sector, then retry it with the retry set
  held = make_sector(zone, "held_retry");
  damage_sector(zone, 60, 5);
  held.tune = retry;
  held.retried = 1;
  place_sector(held);
  wait_irq(50000);
  apb.read(REG_STATUS, status);
  check(status[STATUS_HELD], "STATUS shows the held sector");
  check_eq("held sequence number", status[STATUS_SEQ_LSB+:8], held.seq);
  fw.expect_command(OP_RETRY, 0, 0, 0, "retry of the held sector");
  apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_HOLD);

  // Release the sector if the retry failed too, because it is then held again
  wait_packet_or_hold(held, 60000);
  if (!held.seen && bus.irq === 1'b1) begin
    $display("tb_top:   the retried sector failed again and is held, releasing it");
    apb.read(REG_STATUS, status);
    check(status[STATUS_HELD], "STATUS shows the retried sector held again");
    apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_HOLD);
    fw.expect_command(OP_RELEASE, 0, 0, 0, "release of the retried sector");
  end
  drain(100000);
  if (held.seen) check(held.status_seen[`WP_TU_RETRY_BIT], "retry flag on the retried sector");

  // Hold another and release it as failed
  released = make_sector(zone, "held_release");
  damage_sector(zone, 1200, 6);
  released.outcomes_allowed = 8'h02;
  place_sector(released);
  wait_irq(50000);
  fw.expect_command(OP_RELEASE, 0, 0, 0, "release of the held sector");
  fw.expect_command(OP_RELEASE, 0, 0, 1, "second release with nothing held");
  send_sector(zone, "after_release", 1);
  drain(100000);
endtask

// Wait until a sector's packet has arrived or the interrupt is raised
task automatic wait_packet_or_hold(tb_sector sector, int max_cycles);
  int waited = 0;
  while (!sector.seen && bus.irq !== 1'b1 && waited < max_cycles) begin
    @(negedge clk);
    waited++;
  end
  check(sector.seen || bus.irq === 1'b1, $sformatf(
        "%s left or was held again within %0d cycles", sector.name, max_cycles));
endtask

task automatic wait_irq(int max_cycles);
  int waited = 0;
  while (bus.irq !== 1'b1 && waited < max_cycles) begin
    @(negedge clk);
    waited++;
  end
  check(bus.irq === 1'b1, $sformatf("interrupt within %0d cycles", max_cycles));
endtask

// Flush at beat 200 of a packet with TREADY low
task automatic test_flush_beat_200();
  tb_zone zone = zone_4k(2.2);
  longint flush_cycle;
  open_track(2.2);
  setup_read(zone);
  for (int i = 0; i < 3; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("flushed_%0d", i));
    sector.outcomes_allowed = 8'h21;
    place_sector(sector);
  end

  // Stop the sink after 200 beats of the first packet
  sink.stop_after_beats = 200;
  wait_stop(200000);
  repeat (20) @(negedge clk);
  check(bus.m_axis_tvalid === 1'b1, "packet waiting with TREADY low at beat 200");
  flush_cycle = bus.cycle;
  apb.write(REG_CTRL, 32'h2);
  repeat (20) @(negedge clk);
  sink.stop_after_beats = -1;
  sink.stall_from = -1;
  drain(200000);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, "FLUSH interrupt",
                  32'h1 << `WP_IRQ_FLUSH);

  // Expect every sector gated before the flush to leave flushed
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (!sector.seen || sector.gate_cycle >= flush_cycle) continue;
    check_eq($sformatf("%s outcome after the flush", sector.name),
             sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W], OUT_FLUSHED);
    if (i == 0) check_flushed_tail(sector, 200);
  end

  // Show that later sectors are unharmed
  send_sector(zone, "after_flush", 1);
  drain(80000);
endtask

// Flush while a packet is in the release. The flush is placed mid-packet with TREADY high
// (mode 0), with TREADY low from before the release until 60 cycles after it (mode 1), or
// while the TLAST beat waits with TREADY low (mode 2). FAIL must follow the outcome that the
// packet leaves with.
task automatic flush_in_release(tb_zone zone, int mode);
  string names[3] = '{"flush_streaming", "flush_stalled", "flush_at_tlast"};
  tb_sector sector = make_sector(zone, names[mode]);
  logic [31:0] status;
  logic [2:0] outcome;
  longint valid_cycle;
  int waited = 0;
  sector.exact = (mode == 2);
  sector.outcomes_allowed = (mode == 2) ? 8'h01 : 8'h20;
  if (mode == 1) begin
    sink.stall_from  = bus.cycle;
    sink.stall_until = 64'h7FFF_FFFF_FFFF_FFFF;
  end
  if (mode == 2) sink.stop_after_beats = sector.beats() - 1;
  place_sector(sector);

  // Wait for the packet, or for its TLAST beat in mode 2
  while (!(bus.m_axis_tvalid === 1'b1 && (mode != 2 || bus.m_axis_tlast === 1'b1)) &&
         waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  check(bus.m_axis_tvalid === 1'b1, $sformatf("%s: packet on m_axis before the flush",
                                              sector.name));
  valid_cycle = bus.cycle;
  repeat (mode == 0 ? 8 : 30) @(negedge clk);

  // Flush with every interrupt cause cleared
  apb.write(REG_IRQ_STATUS, 32'hFF);
  $display("tb_top:   %s: flush written at cycle %0d, %0d cycles after the wait for m_axis ended",
           sector.name, bus.cycle, bus.cycle - valid_cycle);
  apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);
  repeat (60) @(negedge clk);
  sink.stall_from = -1;
  sink.stop_after_beats = -1;
  drain(20000);

  // Expect DONE and FLUSH, and FAIL exactly when the packet left other than good
  outcome = sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W];
  apb.read(REG_IRQ_STATUS, status);
  check_eq($sformatf("%s: DONE", sector.name), status[`WP_IRQ_DONE], 1'b1);
  check_eq($sformatf("%s: FLUSH", sector.name), status[`WP_IRQ_FLUSH], 1'b1);
  check_eq($sformatf("%s: FAIL after a packet that left %s", sector.name, outcome_name(outcome)),
           status[`WP_IRQ_FAIL], outcome != OUT_GOOD);
endtask

task automatic test_flush_fail();
  tb_zone zone = default_zone(2.2);
  open_track(2.2);
  setup_read(zone);
  for (int mode = 0; mode < 3; mode++) flush_in_release(zone, mode);

  // Show that a later sector is unharmed
  send_sector(zone, "after_flushes", 1);
  drain(40000);
endtask

task automatic wait_stop(int max_cycles);
  int waited = 0;
  while (sink.stopped == 0 && waited < max_cycles) begin
    @(negedge clk);
    waited++;
  end
  check(sink.stopped != 0, "sink reached beat 200");
endtask

function automatic void check_flushed_tail(tb_sector sector, int from);
  int bad = 0;
  foreach (sector.data_seen[i]) if (i >= from + 1 && sector.data_seen[i] !== 64'h0) bad++;
  check(bad == 0, $sformatf("%s zero data after the flush (%0d beats nonzero)", sector.name, bad));
endfunction

// Settings after reset, before any COMMIT
function automatic tb_zone blank_zone();
  tb_zone zone = new();
  zone.nb = 0;
  zone.mb = 0;
  zone.scr_en = 0;
  zone.scr_seed = 0;
  zone.coded = 0;
  zone.target = '{0, 0, 0, 0, 0};
  foreach (zone.ddnp_weight[c]) zone.ddnp_weight[c] = 0;
  zone.pmem = 0;
  zone.sdet = 0;
  zone.sdec = 0;
  zone.gbud = 0;
  zone.lbud = 0;
  zone.dc_shift = 0;
  zone.pre_len = 0;
  return zone;
endfunction

// Hard reset under traffic, with an APB access and a read gate in the first cycle after it
task automatic test_reset_traffic();
  tb_zone zone = default_zone(2.2);
  tb_sector first;
  logic [31:0] data;
  bit error;
  bit done;
  int waited = 0;
  open_track(2.2);
  setup_read(zone);
  sink.ready_percent = 70;
  for (int i = 0; i < 5; i++) send_sector(zone, $sformatf("before_reset_%0d", i));
  wait_gate_count(4, 40000);
  repeat (700) @(negedge clk);

  // Reset the device alone with sectors in flight
  $display("tb_top:   resetting with %0d gates raised and %0d packets out", formatter.gate_count,
           scoreboard.packets_seen);
  @(negedge clk);
  bus.rst_n <= 1'b0;
  repeat (8) @(negedge clk);
  formatter.reset();
  scoreboard.reset();

  // Place a sector whose gate is high in the first cycle after reset
  open_track(2.2);
  first = make_sector(zone, "gate_at_reset_end");
  first.zone = blank_zone();
  first.outcomes_allowed = 8'h04;
  place_sector(first);
  while (formatter.track_cycle < first.rise_cycle && waited < 2000) begin
    @(negedge clk);
    waited++;
  end
  check_eq("gate placed on the first cycle after reset", formatter.track_cycle, first.rise_cycle);

  // Leave reset with the gate high and an APB read starting in that cycle
  reset_cycle = bus.cycle + 1;
  bus.rst_n <= 1'b1;
  apb.access(1'b0, REG_ID, 32'h0, data, error, done, 1);
  check(done && !error, "ID read in the first cycle after reset accepted");
  check_eq("ID read in the first cycle after reset", data, 32'h5750_0100);
  check_eq("m_axis_tvalid low after reset under traffic", bus.m_axis_tvalid, 1'b0);
  check_eq("gate of the first cycle counted as a rising edge", formatter.gate_count, 1);

  // Commit again and read on with the tables loaded before the reset
  fw.program_and_commit(zone);
  for (int i = 0; i < 3; i++) send_sector(zone, $sformatf("after_reset_%0d", i), 1);
  drain(60000);
  apb.read(REG_STATUS, data);
  check_eq("STATUS idle after the sectors left", data[STATUS_BUSY], 1'b0);
endtask

// Sync-mark statistic over random phase and frequency offset
task automatic test_sync_statistic(int trials);
  tb_zone zone = default_zone(2.2);
  int first = 0;
  real phase;
  real offset;
  load_code_file("tests/cases/code_512.code", 0);
  for (int t = 0; t < trials; t++) begin
    tb_sector sector;
    phase  = real'($urandom_range(999)) / 1000.0;
    offset = (real'($urandom_range(600)) - 300.0) / 100000.0;
    open_track(2.2, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, offset, phase, t + 1);
    if (t == 0) fw.program_and_commit(zone);
    sector = make_sector(zone, $sformatf("trial_%0d", t));
    place_sector(sector);

    // End the gate soon after the codeword starts
    sector.fall_cycle = sector.rise_cycle + 120;
    sector.outcomes_allowed = 8'h0C;
    drain(4000);
    if (sector.seen && sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_TRUNC &&
        !sector.status_seen[`WP_TU_BACKUP_BIT])
      first++;
    else
      $display(
          "tb_top:   sync miss in trial %0d: phase %0.3f, offset %0.4f%%, %s%s",
          t,
          phase,
          100.0 * offset,
          sector.seen ? outcome_name(
              sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]
          ) : "no packet",
          sector.seen && sector.status_seen[`WP_TU_BACKUP_BIT] ? " from the backup" : ""
      );
    scoreboard.done.delete();
  end
  $display("tb_top:   mark found at its first opportunity in %0d of %0d trials", first, trials);
  check(first * 100 >= trials * 99, "sync mark found first in at least 99% of trials");
endtask

// Design a zone's equalizer taps and AGC target for a channel with the model, and take
// the timing chapter's recommended loop gains of the zone's target
function automatic void design_front_end(tb_zone zone, int kind, real density);
  int amplitude = 64;
  int dc_gain = zone.target[0] + zone.target[1] + zone.target[2] + zone.target[3] + zone.target[4];
  string taps = "";
  foreach (zone.eq_tap[i]) begin
    zone.eq_tap[i] = tb_zone_eq_tap(kind, density, amplitude, zone.target[0], zone.target[1],
                                    zone.target[2], zone.target[3], zone.target[4], i);
    if (zone.eq_tap[i] == -1000) fail("the model could not design the zone equalizer");
    taps = {taps, $sformatf(" %0d", zone.eq_tap[i])};
  end
  zone.agc_tgt = tb_zone_agc_target(kind, density, amplitude);
  zone.kp_acq = 5;
  zone.ki_acq = 9;

  // Pick the tracking gains by target, PR(12321) with DC response and EEPR4 without
  zone.kp_trk = dc_gain != 0 ? 5 : 6;
  zone.ki_trk = dc_gain != 0 ? 8 : 12;
  zone.mrk_len = 0;
  zone.acq_len = 112;
  $display("tb_top:   zone at %0.1f Gb/s: equalizer taps%s, AGC target %0d", zone.rate_gbps, taps,
           zone.agc_tgt);
endfunction

// Use case 2 sync statistic on one zone: EEPR4 on the Lorentzian channel at density 2.5
task automatic test_sync_zone(real rate_gbps, int trials);
  tb_zone zone = default_zone(rate_gbps);
  zone.target = '{12, 24, 0, -24, -12};
  design_front_end(zone, CH_LORENTZ, 2.5);
  sync_zone_trials(zone, $sformatf("zone %0.1f Gb/s", rate_gbps), CH_LORENTZ, 2.5, 26.0, 7000,
                   trials);
endtask
