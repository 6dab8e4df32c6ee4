// Channel-quality metric tests

typedef struct {
  logic [31:0] lowrel;
  logic [31:0] sectors;
  logic [31:0] fails;
  logic [31:0] cuts;
  logic [31:0] overruns;
  logic [31:0] sync_miss;
  logic [31:0] sync_backup;
  logic [31:0] ta;
  logic [31:0] stall_total;
} metric_counters_t;

function automatic bit counters_equal(metric_counters_t a, metric_counters_t b);
  return a.lowrel == b.lowrel && a.sectors == b.sectors && a.fails == b.fails &&
      a.cuts == b.cuts && a.overruns == b.overruns && a.sync_miss == b.sync_miss &&
      a.sync_backup == b.sync_backup && a.ta == b.ta && a.stall_total == b.stall_total;
endfunction

// First packet and first front-end record of the current counter interval
int metric_first_packet = 0;
int metric_first_record = 0;

// Compare the front-end group with the model's record of one sector
task automatic check_fe_metrics(int record, string what);
  logic [15:0] address[7] = '{
      REG_MET_EQ_ERR_SUM,
      REG_MET_EQ_ERR_COUNT,
      REG_MET_SYNC_ERR,
      REG_MET_FREQ,
      REG_MET_AGC_GAIN,
      REG_MET_PHASE_ERR_SUM,
      REG_MET_PHASE_ERR_COUNT
  };
  string name[7] = '{
      "MET_EQ_ERR_SUM",
      "MET_EQ_ERR_COUNT",
      "MET_SYNC_ERR",
      "MET_FREQ",
      "MET_AGC_GAIN",
      "MET_PHASE_ERR_SUM",
      "MET_PHASE_ERR_COUNT"
  };
  logic [31:0] seen[7];
  longint expected;

  // Read the whole group first so that every value belongs to one update
  foreach (address[i]) apb.read(address[i], seen[i]);
  for (int i = 0; i < 7; i++) begin
    expected = tb_record_metric(record, i);
    if (expected < 0) begin
      fail($sformatf("%s: model record %0d of %s is gone", what, record, name[i]));
      continue;
    end
    check_eq($sformatf("%s %s of front-end record %0d", what, name[i], record), seen[i],
             32'(expected));
  end
  $display("tb_top:   %s: record %0d, MSE %0d/%0d, sync errors %0d, freq 0x%04h, gain 0x%03h, phase %0d/%0d",
           what, record, seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], seen[6]);
endtask

// Check each front-end record a few cycles after the model reports it
task automatic watch_fe_metrics(int records, int max_cycles, string what);
  int checked = 0;
  int waited = 0;
  while (checked < records && waited < max_cycles) begin
    if (formatter.records_seen > metric_first_record + checked) begin
      repeat (16) @(negedge clk);
      waited += 16;
      check_fe_metrics(formatter.records_seen - 1, what);
      checked = formatter.records_seen - metric_first_record;
    end else begin
      @(negedge clk);
      waited++;
    end
  end
  check(checked >= records, $sformatf("%s: %0d of %0d front-end reports seen", what, checked,
                                      records));
endtask

task automatic read_counters(output metric_counters_t counters);
  apb.read(REG_MET_LOWREL, counters.lowrel);
  apb.read(REG_MET_SECTORS, counters.sectors);
  apb.read(REG_MET_FAILS, counters.fails);
  apb.read(REG_MET_CUTS, counters.cuts);
  apb.read(REG_MET_OVERRUNS, counters.overruns);
  apb.read(REG_MET_SYNC_MISS, counters.sync_miss);
  apb.read(REG_MET_SYNC_BACKUP, counters.sync_backup);
  apb.read(REG_MET_TA, counters.ta);
  apb.read(REG_MET_STALL_TOTAL, counters.stall_total);
endtask

// Take a snapshot and compare the counters with the packets and records of the interval
task automatic check_counters(string what, output metric_counters_t counters);
  int sectors = 0;
  int fails = 0;
  int cuts = 0;
  int overruns = 0;
  int miss = 0;
  int backup = 0;
  int ta = 0;
  longint lowrel = 0;
  bit lowrel_known = 1;
  logic [31:0] iter;
  logic [31:0] stall_last;
  tb_sector last = null;

  // Count the interval's packets and front-end reports
  for (int i = metric_first_packet; i < scoreboard.done.size(); i++) begin
    tb_sector sector = scoreboard.done[i];
    int outcome;
    if (!sector.seen) continue;
    outcome = int'(sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    sectors++;

    // MET_FAILS takes the outcome at the hand-over, which the first beat still carries
    if (sector.status_first[`WP_TU_OUT_LSB+:`WP_OUT_W] != OUT_GOOD) fails++;
    if (sector.status_seen[`WP_TU_CUT_BIT]) cuts++;
    if (outcome == OUT_OVERRUN) overruns++;
    if (sector.lowrel < 0) lowrel_known = 0;
    else lowrel += sector.lowrel;
    last = sector;
  end
  for (int r = metric_first_record; r < formatter.records_seen; r++) begin
    if (tb_record_field(r, REC_STATUS) < 0) begin
      fail($sformatf("%s: front-end record %0d is gone, so the interval's reports cannot be counted",
                     what, r));
      break;
    end
    if (tb_record_field(r, REC_STATUS) == FE_NOSYNC) miss++;
    if (tb_record_field(r, REC_BACKUP) == 1) backup++;
    if (tb_record_field(r, REC_TA) == 1) ta++;
  end

  // Snapshot, then read every counter
  apb.write(REG_MET_CTRL, 32'h1);
  read_counters(counters);
  $display("tb_top:   %s: snapshot of %0d packets and %0d reports", what, sectors,
           formatter.records_seen - metric_first_record);
  $display("tb_top:   %s: LOWREL %0d, SECTORS %0d, FAILS %0d, CUTS %0d, OVERRUNS %0d", what,
           counters.lowrel, counters.sectors, counters.fails, counters.cuts, counters.overruns);
  $display("tb_top:   %s: SYNC_MISS %0d, SYNC_BACKUP %0d, TA %0d, STALL_TOTAL %0d", what,
           counters.sync_miss, counters.sync_backup, counters.ta, counters.stall_total);
  check_eq({what, " MET_SECTORS"}, counters.sectors, sectors);
  check_eq({what, " MET_FAILS"}, counters.fails, fails);
  check_eq({what, " MET_CUTS"}, counters.cuts, cuts);
  check_eq({what, " MET_OVERRUNS"}, counters.overruns, overruns);
  check_eq({what, " MET_SYNC_MISS"}, counters.sync_miss, miss);
  check_eq({what, " MET_SYNC_BACKUP"}, counters.sync_backup, backup);
  check_eq({what, " MET_TA"}, counters.ta, ta);

  // The model replays every detector pass unless a cut or a retry hid some
  if (lowrel_known) check_eq({what, " MET_LOWREL against the model"}, counters.lowrel, lowrel);
  else
    $display("tb_top:   %s: MET_LOWREL %0d not compared, a cut or retry hid detector passes",
             what, counters.lowrel);

  // Decode values describe the last packet
  if (last != null) begin
    apb.read(REG_MET_ITER, iter);
    check_eq({what, " MET_ITER global"}, iter[2:0], last.status_seen[`WP_TU_GLOB_LSB+:3]);
    check_eq({what, " MET_ITER local"}, iter[11:8], last.status_seen[`WP_TU_LOC_LSB+:4]);
    check_eq({what, " MET_ITER unsatisfied"}, iter[27:16], last.status_seen[`WP_TU_UNSAT_LSB+:12]);
    check_eq({what, " MET_ITER zero bits"}, {iter[31:28], iter[15:12], iter[7:3]}, 0);
    apb.read(REG_MET_STALL_LAST, stall_last);
    check(stall_last <= counters.stall_total || counters.stall_total == 0 && sectors == 0,
          $sformatf("%s MET_STALL_LAST %0d within MET_STALL_TOTAL %0d", what, stall_last,
                    counters.stall_total));
  end
  metric_first_packet = scoreboard.done.size();
  metric_first_record = formatter.records_seen;
endtask

task automatic metric_interval_start();
  metric_first_packet = scoreboard.done.size();
  metric_first_record = formatter.records_seen;
endtask

// Front-end group per sector, then the counters over two snapshot intervals
task automatic test_metrics_frontend();
  tb_zone zone = default_zone(2.2);
  tb_sector sector;
  metric_counters_t first;
  metric_counters_t again;
  metric_counters_t second;
  logic [31:0] stall_last;
  int primary = zone.pre_len;
  int backup = zone.pre_len + zone.bak_off;
  zone.ta_thr = 30;
  zone.ta_ext = 16;

  // Keep the signal below the highest asperity threshold the field holds
  open_track(2.2, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.0, 1, 12.0);
  setup_read(zone);
  metric_interval_start();
  send_sector(zone, "metric_clean_0", 1);
  send_sector(zone, "metric_clean_1", 1);
  sector = make_sector(zone, "metric_backup");
  for (int i = 0; i < 6; i++) tb_sector_flip(primary + 2 * i);
  sector.exact = 1;
  place_sector(sector);
  sector = make_sector(zone, "metric_asperity");
  place_sector(sector, GAP_CYCLES, 0, 1.5);
  sector = make_sector(zone, "metric_no_mark");
  for (int i = 0; i < 6; i++) begin
    tb_sector_flip(primary + 2 * i);
    tb_sector_flip(backup + 2 * i);
  end
  sector.outcomes_allowed = 8'h04;
  place_sector(sector);
  send_sector(zone, "metric_clean_2", 1);
  watch_fe_metrics(6, 60000, "metrics_frontend");
  drain(60000);
  check_counters("first interval", first);
  check(first.sync_miss == 1 && first.sync_backup >= 1 && first.ta >= 1,
        "first interval holds a missed mark, a backup mark and an asperity");

  // Counters read as the snapshot while new events arrive
  send_sector(zone, "metric_alone", 1);
  drain(20000);
  read_counters(again);
  check(counters_equal(again, first), "counters read the earlier snapshot until the next SNAP");

  // One decode alone: its stall count is the whole interval's
  check_counters("second interval", second);
  check_eq("second interval has one packet", second.sectors, 1);
  apb.read(REG_MET_STALL_LAST, stall_last);
  if (scoreboard.done.size() > 0 &&
      scoreboard.done[$].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W] == 1)
    check_eq("MET_STALL_TOTAL of a single decode equals MET_STALL_LAST", second.stall_total,
             stall_last);
  check_fe_metrics(formatter.records_seen - 1, "after the last sector");

  // An empty interval reads zero
  check_counters("empty interval", second);
  check(second.sectors == 0 && second.stall_total == 0 && second.lowrel == 0,
        "an interval with no sector counts nothing");
endtask

// Event counters across noisy sectors, cuts and overruns
task automatic test_metrics_events();
  tb_zone zone = default_zone(2.2);
  tb_zone hard = default_zone(2.2);
  metric_counters_t counters;
  int most;
  hard.gbud = 7;
  hard.lbud = 15;
  hard.lead = 300;

  // Noisy sectors needing several global iterations
  open_track(2.2, CH_TANH, 1.5, 0, 21.0, 0.10, 0.15);
  setup_read(zone);
  metric_interval_start();
  for (int i = 0; i < 6; i++) send_sector(zone, $sformatf("metric_noisy_%0d", i));
  drain(150000);
  most = report_iterations("metrics noisy");
  check_counters("noisy interval", counters);
  check(most >= 2, $sformatf("some noisy sector needed several global iterations (%0d)", most));

  // Hard sectors back to back force cuts
  fw.program_and_commit(hard);
  for (int i = 0; i < 12; i++) send_damaged(hard, $sformatf("metric_hard_%0d", i), hard_flips * 2);
  drain(400000);
  check_counters("cut interval", counters);
  check(counters.cuts > 0, "the cut interval counted cuts");

  // Long backpressure gives overruns
  fw.program_and_commit(zone);
  sink.stall_from  = bus.cycle;
  sink.stall_until = bus.cycle + 30000;
  for (int i = 0; i < 15; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("metric_backlog_%0d", i));
    sector.outcomes_allowed = 8'h13;
    place_sector(sector);
  end
  drain(200000);
  check_counters("overrun interval", counters);
  check(counters.overruns > 0, "the overrun interval counted overruns");
endtask

// Send one damaged sector alone, so no cut can act on it, and compare MET_LOWREL
task automatic lowrel_sector(tb_zone zone, string name, int flips, ref int several,
                             ref int converged);
  metric_counters_t counters;
  tb_sector sector;
  int glob;
  send_damaged(zone, name, flips);
  drain(80000);
  check_counters(name, counters);
  if (scoreboard.done.size() == 0 || !scoreboard.done[$].seen) begin
    fail($sformatf("%s: no packet", name));
    return;
  end
  sector = scoreboard.done[$];
  glob = int'(sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
  $display("tb_top:   %s: %0d global iterations, MET_LOWREL %0d, model %0d", name, glob,
           counters.lowrel, sector.lowrel);
  check(!sector.status_seen[`WP_TU_CUT_BIT], {name, " was not cut"});
  check(sector.lowrel >= 0, {name, " has a model count of low-reliability LLRs"});
  if (glob >= 2 && sector.lowrel >= 0 && !sector.status_seen[`WP_TU_CUT_BIT]) begin
    several++;
    if (sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_GOOD) converged++;
  end
endtask

// MET_LOWREL of lone sectors that need several global iterations
task automatic test_metrics_lowrel_globals();
  tb_zone zone = default_zone(2.2);
  int noisy_flips[4] = '{20, 40, 60, 100};
  int clean_flips[4] = '{40, 80, 120, 160};
  int mild_flips[4] = '{10, 20, 30, 40};
  int several = 0;
  int converged = 0;
  zone.gbud = 6;
  zone.lbud = 1;

  // Noise keeps many LLRs small, flips force more global iterations
  open_track(2.2, CH_TANH, 1.5, 0, 24.0, 0.10, 0.15);
  setup_read(zone);
  metric_interval_start();
  foreach (noisy_flips[i])
    lowrel_sector(zone, $sformatf("lowrel_noisy_%0d_flips", noisy_flips[i]), noisy_flips[i],
                  several, converged);

  // Without noise the flipped bits alone set the global iterations
  open_track(2.2);
  foreach (clean_flips[i])
    lowrel_sector(zone, $sformatf("lowrel_clean_%0d_flips", clean_flips[i]), clean_flips[i],
                  several, converged);

  // Milder noise and two local iterations per global let some sectors converge late
  zone.lbud = 2;
  open_track(2.2, CH_TANH, 1.5, 0, 27.0);
  fw.program_and_commit(zone);
  foreach (mild_flips[i])
    lowrel_sector(zone, $sformatf("lowrel_mild_%0d_flips", mild_flips[i]), mild_flips[i],
                  several, converged);
  void'(report_iterations("metrics_lowrel_globals"));
  $display("tb_top:   MET_LOWREL compared on %0d sectors of two or more global iterations, %0d of them converged",
           several, converged);
  check(several >= 2, $sformatf("MET_LOWREL compared on %0d sectors of two or more global iterations",
                                several));
endtask

// Front-end reports from record first on whose done cycle is before a limit
function automatic void count_reports(int first, int last, longint limit, output int miss,
                                      output int backup, output int ta);
  miss = 0;
  backup = 0;
  ta = 0;
  for (int r = first; r < last; r++) begin
    if (formatter.gated[r].done_cycle >= limit) continue;
    if (tb_record_field(r, REC_STATUS) == FE_NOSYNC) miss++;
    if (tb_record_field(r, REC_BACKUP) == 1) backup++;
    if (tb_record_field(r, REC_TA) == 1) ta++;
  end
endfunction

// Write MET_CTRL.SNAP with the access phase in a given cycle of the bench's count
task automatic snapshot_at(longint access_cycle, output bit on_time);
  on_time = 0;
  while (bus.cycle < access_cycle - 1) @(negedge clk);
  if (bus.cycle != access_cycle - 1) begin
    fail($sformatf("snapshot for cycle %0d asked for too late (cycle %0d)", access_cycle,
                   bus.cycle));
    return;
  end

  // Setup phase, then the access phase whose closing edge takes the copy
  bus.psel <= 1'b1;
  bus.penable <= 1'b0;
  bus.pwrite <= 1'b1;
  bus.paddr <= REG_MET_CTRL;
  bus.pwdata <= 32'h1;
  bus.pstrb <= 4'hF;
  bus.pprot <= 3'b000;
  @(negedge clk);
  bus.penable <= 1'b1;
  #1;
  on_time = bus.pready === 1'b1 && bus.pslverr === 1'b0 && bus.cycle == access_cycle;
  for (int i = 0; i < 64 && bus.pready !== 1'b1; i++) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  apb.idle();
  check(on_time, $sformatf("SNAP write completed without wait state in cycle %0d", access_cycle));
endtask

// Index of eq_gate in the front-end model's outputs (WP_FO_EQ_GATE)
localparam int FE_OUT_EQ_GATE = 20;

// The framer reports a falling gate 7 cycles after eq_gate falls, so the model shows it early
task automatic predict_gate_report(int max_cycles, output longint report_cycle);
  bit previous = 0;
  report_cycle = -1;
  for (int waited = 0; waited < max_cycles; waited++) begin
    @(negedge clk);
    #3;
    if (previous && tb_fe_out(FE_OUT_EQ_GATE) == 0) begin
      report_cycle = bus.cycle + 7;
      return;
    end
    previous = tb_fe_out(FE_OUT_EQ_GATE) != 0;
  end
endtask

// A snapshot taken near a front-end done report, then one at a quiet time
task automatic snapshot_around_report(string what, int offset, int expect_miss,
                                      int expect_backup, int expect_ta);
  metric_counters_t edge_counters;
  metric_counters_t rest;
  longint report_cycle;
  longint copy_cycle;
  int first_record = metric_first_record;
  int first_packet = metric_first_packet;
  int miss;
  int backup;
  int ta;
  int packets = 0;
  bit on_time;
  tb_sector gated;

  // Time the copy from the model's equalizer gate
  predict_gate_report(200000, report_cycle);
  if (report_cycle < 0) begin
    fail({what, ": the gate never fell in the model"});
    return;
  end
  copy_cycle = report_cycle + offset;
  snapshot_at(copy_cycle, on_time);
  read_counters(edge_counters);
  check(formatter.records_seen > first_record, {what, ": the model reported the sector"});
  if (formatter.records_seen <= first_record) return;
  gated = formatter.gated[formatter.records_seen-1];
  $display("tb_top:   %s: report in cycle %0d, copy in cycle %0d, %0d after the report", what,
           gated.done_cycle, copy_cycle, copy_cycle - gated.done_cycle);
  check_eq({what, ": report cycle predicted from the gate"}, gated.done_cycle, report_cycle);

  // Reports before the copy cycle belong to the closed interval
  count_reports(first_record, formatter.records_seen, copy_cycle, miss, backup, ta);
  $display("tb_top:   %s: closed interval SYNC_MISS %0d, SYNC_BACKUP %0d, TA %0d (model %0d, %0d, %0d)",
           what, edge_counters.sync_miss, edge_counters.sync_backup, edge_counters.ta, miss, backup,
           ta);
  check_eq({what, ": MET_SYNC_MISS of the closed interval"}, edge_counters.sync_miss, miss);
  check_eq({what, ": MET_SYNC_BACKUP of the closed interval"}, edge_counters.sync_backup, backup);
  check_eq({what, ": MET_TA of the closed interval"}, edge_counters.ta, ta);
  check_eq({what, ": report has the expected flags"}, {
           tb_record_field(formatter.records_seen - 1, REC_STATUS) == FE_NOSYNC,
           tb_record_field(formatter.records_seen - 1, REC_BACKUP) == 1,
           tb_record_field(formatter.records_seen - 1, REC_TA) == 1},
           {expect_miss[0], expect_backup[0], expect_ta[0]});

  // The rest of the events land in the next interval
  drain(60000);
  apb.write(REG_MET_CTRL, 32'h1);
  read_counters(rest);
  check_eq({what, ": MET_SYNC_MISS of the next interval"}, rest.sync_miss,
           (offset <= 0 ? expect_miss : 0));
  check_eq({what, ": MET_SYNC_BACKUP of the next interval"}, rest.sync_backup,
           (offset <= 0 ? expect_backup : 0));
  check_eq({what, ": MET_TA of the next interval"}, rest.ta, (offset <= 0 ? expect_ta : 0));

  // Packet counters are split at an unknown cycle, so check their sum
  for (int i = first_packet; i < scoreboard.done.size(); i++) if (scoreboard.done[i].seen) packets++;
  check_eq({what, ": MET_SECTORS over both intervals"}, edge_counters.sectors + rest.sectors,
           packets);
  check_eq({what, ": MET_FAILS over both intervals"}, edge_counters.fails + rest.fails, packets);
  metric_first_packet = scoreboard.done.size();
  metric_first_record = formatter.records_seen;
endtask

// Counter events in the cycle of a snapshot and in the cycles beside it
task automatic test_metrics_snapshot_edge();
  tb_zone zone = default_zone(2.2);
  metric_counters_t counters;
  tb_sector sector;
  int primary = zone.pre_len;
  int offsets[3] = '{0, -1, 1};
  zone.ta_thr = 30;
  zone.ta_ext = 16;

  // Keep the signal below the highest asperity threshold the field holds
  open_track(2.2, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.0, 1, 12.0);
  setup_read(zone);
  metric_interval_start();
  send_sector(zone, "edge_clean", 1);
  drain(20000);
  check_counters("edge baseline", counters);

  // A gate with no preamble ends in a no-sync report at its falling edge
  foreach (offsets[k]) begin
    string what = $sformatf("no-sync report, copy %0d cycles from it", offsets[k]);
    send_empty_gate(zone, $sformatf("edge_empty_%0d", k), 400);
    snapshot_around_report(what, offsets[k], 1, 0, 0);
  end

  // A truncated sector on its backup mark with an asperity before the gate falls
  sector = make_sector(zone, "edge_backup_asperity");
  for (int i = 0; i < 6; i++) tb_sector_flip(primary + 2 * i);
  place_sector(sector, GAP_CYCLES, 0, 1.5);
  sector.fall_cycle = sector.rise_cycle + (sector.fall_cycle - sector.rise_cycle) * 3 / 4;
  sector.outcomes_allowed = 8'h08;
  snapshot_around_report("truncated report with backup and TA, copy in its cycle", 0, 0, 1, 1);
endtask

// Interlock stall cycles of a decode of a number of local iterations, from the edge order.
// The layer interlock rules of the LDPC chapter are applied edge by edge. The iteration phase
// ends with the cycle of the stop decision, so a read of the next iteration that still waits
// in that cycle counts it as a stall. Layers of more than 54 edges would need the buffer-full
// rule, which is not modelled, so they return -1.
function automatic int interlock_stalls(tb_code code, int iterations);
  int first_edge[$];
  int size[$];
  longint ready_at[int];
  longint cycle = 0;
  longint previous_last = -1;
  longint last;
  longint decision_read = -1;
  longint decision = -1;
  int previous_size = 0;
  int stalls = 0;
  int start = 0;
  if (iterations <= 0) return 0;

  // Split the edge list into its first MB layers
  for (int e = 0; e < code.columns.size() && size.size() < code.mb; e++) begin
    if (code.layer_end[e]) begin
      first_edge.push_back(start);
      size.push_back(e - start + 1);
      start = e + 1;
    end
  end
  if (size.size() != code.mb) return -1;
  foreach (size[k]) if (size[k] > 54) return -1;

  // Issue every edge at its earliest cycle, through one extra iteration that the decision ends
  for (int iteration = 0; iteration <= iterations; iteration++) begin
    foreach (size[k]) begin
      for (int p = 0; p < size[k]; p++) begin
        int column = code.columns[first_edge[k]+p];
        longint earliest = cycle;
        if (ready_at.exists(column) && ready_at[column] > earliest) earliest = ready_at[column];
        if (p == size[k] - 1 && previous_last >= 0 && previous_last + previous_size > earliest)
          earliest = previous_last + previous_size;
        if (p == size[k] - 1 && k == 0 && decision_read >= 0 && decision_read - 1 > earliest)
          earliest = decision_read - 1;

        // The stop decision drops the reads of the iteration after the last
        if (iteration == iterations && cycle > decision) return stalls;
        if (iteration == iterations && earliest > decision)
          return stalls + int'(decision - cycle) + 1;
        stalls += int'(earliest - cycle);
        cycle = earliest;
        if (p == size[k] - 1) last = cycle;
        cycle++;
      end

      // Write-back of edge p lands 10 + p cycles after the layer's last edge
      for (int p = 0; p < size[k]; p++) ready_at[code.columns[first_edge[k]+p]] = last + 11 + p;
      previous_last = last;
      previous_size = size[k];
      if (k == size.size() - 1) begin
        decision_read = last + 4 + size[k];
        decision = decision_read + 3;
      end
    end
  end
  return stalls;
endfunction

// Compare the stall metrics of lone sectors with the stalls computed from the edge order
task automatic stall_sectors(tb_zone zone, tb_code code, int count, int flips, string what,
                             ref int compared);
  metric_counters_t counters;
  logic [31:0] stall_last;
  for (int i = 0; i < count; i++) begin
    string name = $sformatf("%s_%0d", what, i);
    tb_sector sector;
    int glob;
    int loc;
    int last_expected;
    int total_expected;
    if (flips > 0) send_damaged(zone, name, flips);
    else send_sector(zone, name);
    drain(zone.size4k ? 80000 : 40000);
    check_counters(name, counters);
    apb.read(REG_MET_STALL_LAST, stall_last);
    if (scoreboard.done.size() == 0 || !scoreboard.done[$].seen) begin
      fail($sformatf("%s: no packet", name));
      continue;
    end
    sector = scoreboard.done[$];
    glob = int'(sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
    loc = int'(sector.status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
    if (glob < 1 || sector.status_seen[`WP_TU_CUT_BIT]) begin
      fail($sformatf("%s: %0d global iterations, cut %0d, so no decode to compare", name, glob,
                     sector.status_seen[`WP_TU_CUT_BIT]));
      continue;
    end

    // Every decode before the last ran the whole local budget
    last_expected = interlock_stalls(code, loc);
    total_expected = last_expected + (glob - 1) * interlock_stalls(code, zone.lbud);
    $display("tb_top:   %s: G %0d, L %0d, MET_STALL_LAST %0d (computed %0d), MET_STALL_TOTAL %0d (computed %0d)",
             name, glob, loc, stall_last, last_expected, counters.stall_total, total_expected);
    check_eq({name, " MET_STALL_LAST against the edge order"}, stall_last, last_expected);
    check_eq({name, " MET_STALL_TOTAL against the edge order"}, counters.stall_total,
             total_expected);
    compared++;
  end
endtask

// Snapshots every few hundred cycles while one sector decodes. The stalls of a decode enter
// MET_STALL_TOTAL at its done pulse, so each interval holds whole decodes only.
task automatic stall_snapshots(tb_zone zone, tb_code code, int flips, string name,
                               output int decodes);
  metric_counters_t counters;
  longint sum = 0;
  longint seen[$];
  int per_decode = interlock_stalls(code, zone.lbud);
  int intervals = 0;
  int partial = 0;
  int waited = 0;
  int glob;
  int loc;
  int last;
  tb_sector sector;
  decodes = 0;
  send_damaged(zone, name, flips);
  while ((formatter.pending() > 0 || scoreboard.outstanding() > 0) && waited < 80000) begin
    repeat (300) @(negedge clk);
    waited += 300;
    apb.write(REG_MET_CTRL, 32'h1);
    read_counters(counters);
    seen.push_back(counters.stall_total);
  end
  drain(20000);
  apb.write(REG_MET_CTRL, 32'h1);
  read_counters(counters);
  seen.push_back(counters.stall_total);
  metric_interval_start();
  if (scoreboard.done.size() == 0 || !scoreboard.done[$].seen) begin
    fail($sformatf("%s: no packet", name));
    return;
  end
  sector = scoreboard.done[$];
  glob = int'(sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
  loc = int'(sector.status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
  last = interlock_stalls(code, loc);

  // An interval holds some decodes of the whole budget, and perhaps the last decode
  foreach (seen[i]) begin
    longint value = seen[i];
    sum += value;
    if (value == 0) continue;
    intervals++;
    if (per_decode <= 0 || (value % per_decode != 0 && (value < last || (value - last) % per_decode != 0)))
      partial++;
  end
  $display("tb_top:   %s: G %0d, L %0d, %0d stall cycles over %0d intervals, %0d intervals not whole decodes",
           name, glob, loc, sum, intervals, partial);
  check(!sector.status_seen[`WP_TU_CUT_BIT], {name, " was not cut"});
  if (glob >= 2)
    check(intervals >= 2, $sformatf("%s: its decodes fell into %0d intervals", name, intervals));
  decodes = glob;
  check_eq({name, " MET_STALL_TOTAL summed over the intervals"}, sum,
           (glob - 1) * per_decode + last);
  check_eq({name, " intervals holding part of a decode"}, partial, 0);
endtask

// Stall metrics of the ordered and the badly ordered 512-byte code and of the 4 KiB code
task automatic test_metrics_stalls();
  tb_zone zone = default_zone(2.2);
  tb_zone bad = default_zone(2.2);
  tb_zone single = default_zone(2.2);
  tb_code ordered = new();
  tb_code disordered = new();
  tb_code code_big = new();
  tb_zone zone_big = zone_4k(2.2);
  bit refused;
  int compared = 0;
  int decodes = 0;
  zone.lbud = 4;
  zone.gbud = 5;
  bad.lbud = 4;
  bad.gbud = 5;
  bad.ebank = 1;
  zone_big.lbud = 4;
  single.lbud = 1;
  single.gbud = 5;
  void'(ordered.load("tests/cases/code_512.code"));
  void'(disordered.load("tests/cases/code_512_bad.code"));
  check(interlock_stalls(ordered, 1) >= 0 && interlock_stalls(disordered, 1) >= 0,
        "both codes have layers the computation covers");

  // Clean and damaged sectors on the ordered code
  open_track(2.2, CH_TANH, 1.5, 0, 26.0, 0.10, 0.15);
  setup_read(zone);
  metric_interval_start();
  stall_sectors(zone, ordered, 2, 0, "stall_ordered_clean", compared);
  stall_sectors(zone, ordered, 2, 60, "stall_ordered_damaged", compared);

  // One local iteration per global spreads a sector over several short decodes
  fw.program_and_commit(single);
  for (int attempt = 0; attempt < 3 && decodes < 2; attempt++)
    stall_snapshots(single, ordered, 60 + 20 * attempt,
                    $sformatf("stall_ordered_snapshots_%0d", attempt), decodes);
  check(decodes >= 2, $sformatf("a sector of several decodes met the snapshots (%0d decodes)",
                                decodes));

  // The same on the badly ordered code in the other bank
  load_code(disordered, 1, refused);
  check(!refused, "badly ordered code loaded into edge bank 1");
  fw.program_and_commit(bad);
  stall_sectors(bad, disordered, 2, 0, "stall_bad_clean", compared);
  stall_sectors(bad, disordered, 2, 60, "stall_bad_damaged", compared);

  // One 4 KiB sector, whose layers differ in length
  void'(code_big.load("tests/cases/code_4k.code"));
  setup_read(zone_big);
  stall_sectors(zone_big, code_big, 1, 0, "stall_4k_clean", compared);
  check(compared == 9, $sformatf("stall metrics compared on %0d of 9 sectors", compared));
endtask
