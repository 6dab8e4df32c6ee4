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
    if (outcome != OUT_GOOD) fails++;
    if (sector.status_seen[`WP_TU_CUT_BIT]) cuts++;
    if (outcome == OUT_OVERRUN) overruns++;
    if (sector.lowrel < 0) lowrel_known = 0;
    else lowrel += sector.lowrel;
    last = sector;
  end
  for (int r = metric_first_record; r < formatter.records_seen; r++) begin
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
  zone.ta_thr = 60;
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
