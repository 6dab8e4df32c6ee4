// Order-queue tests

localparam int QUEUE_NORMAL_GATES = 16;
localparam int QUEUE_LATE_GATES = 3;
localparam int QUEUE_HOPELESS = `WP_SLOTS;
localparam int QUEUE_SPACING_CYCLES = 2000;
localparam int QUEUE_NORMAL_ENTRIES = 12;

// Check the zero payload and counts of flushed packets. The packet that the release had
// accepted at the flush keeps the beats it presented before it.
function automatic void check_flushed_packets(string what, longint flush_cycle,
                                              int in_release = -1);
  int flushed = 0;
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    if (!sector.seen || sector.gate_cycle >= flush_cycle) continue;
    flushed++;
    if (int'(sector.index) == in_release) begin
      check_flushed_tail(sector, 0);
      continue;
    end
    check_flushed_tail(sector, -1);
    check_eq($sformatf("%s: %s G, L and unsatisfied zero", what, sector.name),
             sector.status_seen[`WP_TU_UNSAT_LSB+`WP_TU_UNSAT_W-1:`WP_TU_GLOB_LSB], 0);
    check_eq($sformatf("%s: %s CUT, BACKUP and TA clear", what, sector.name),
             {sector.status_seen[`WP_TU_CUT_BIT], sector.status_seen[`WP_TU_BACKUP_BIT],
              sector.status_seen[`WP_TU_TA_BIT]}, 0);
  end
  $display("tb_top:   %s: %0d packets of gates before the flush", what, flushed);
endfunction

// Wait for STATUS.HELD and check the held sequence number
task automatic wait_held(tb_sector sector, int max_cycles, string what);
  logic [31:0] status;
  int waited = 0;
  apb.read(REG_STATUS, status);
  while (status[STATUS_HELD] !== 1'b1 && waited < max_cycles) begin
    repeat (16) @(negedge clk);
    waited += 16;
    apb.read(REG_STATUS, status);
  end
  check(status[STATUS_HELD] === 1'b1, $sformatf("%s: %s held", what, sector.name));
  check_eq($sformatf("%s: held sequence number", what), status[STATUS_SEQ_LSB+:8], sector.seq);
endtask

// Fill every working slot with sectors that end not converged under hold, so that none can
// be cut. Each is spaced far enough from the next that it has finished before the next lead
// point, because an unfinished one would be cut and give its slot away.
function automatic void hold_fill_slots(tb_zone zone, int seed, ref tb_sector hopeless[$]);
  for (int i = 0; i < QUEUE_HOPELESS; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("hopeless_%0d", i));
    damage_sector(zone, 1200, seed + i);
    sector.outcomes_allowed = 8'h02;
    place_sector(sector, i == 0 ? GAP_CYCLES : QUEUE_SPACING_CYCLES);
    hopeless.push_back(sector);
  end
endfunction

// Send three followers whose first beats find no slot, the second with its gate dropped in the
// middle of its sector, and wait until the last is on the media with its first beat taken
task automatic send_no_slot_followers(tb_zone zone, ref tb_sector followers[$]);
  for (int i = 0; i < 3; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("no_slot_%0d", i));
    place_sector(sector, i == 0 ? QUEUE_SPACING_CYCLES : GAP_CYCLES);
    followers.push_back(sector);
  end
  followers[1].fall_cycle = (followers[1].rise_cycle + followers[1].fall_cycle) / 2;
  wait_gate_count(QUEUE_HOPELESS + 3, 60000);
  repeat (300) @(negedge clk);
  check(formatter.records_seen == QUEUE_HOPELESS + 2, $sformatf(
        "last follower still on the media (%0d front-end reports)", formatter.records_seen));
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_OVERRUN, "OVERRUN with every slot kept",
                  32'h1 << `WP_IRQ_OVERRUN);
endtask

// Release the held sectors in read-gate order
task automatic release_hopeless(ref tb_sector hopeless[$], input string what);
  foreach (hopeless[i]) begin
    wait_held(hopeless[i], 20000, what);
    apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_HOLD);
    fw.expect_command(OP_RELEASE, 0, 0, 0, $sformatf("%s: RELEASE of %s", what, hopeless[i].name));
  end
endtask

// Expected outcome of a sector that finds no free slot, from the front-end model's record and
// the order queue. A gate that finds twelve entries in use, or a first beat without a slot,
// makes an overrun. A sector that delivered no beat otherwise leaves with its front-end outcome.
// Returns -1 when the model no longer holds the record.
function automatic int no_slot_outcome(tb_sector sector);
  int ahead = 0;
  int beats;
  int status;
  if (sector.record < 0) return -1;
  beats  = tb_record_field(sector.record, REC_BEATS);
  status = tb_record_field(sector.record, REC_STATUS);
  if (beats < 0 || status < 0) return -1;
  foreach (formatter.gated[i]) begin
    tb_sector other = formatter.gated[i];
    if (other.index >= sector.index) continue;
    if (!other.seen || other.first_cycle > sector.gate_cycle) ahead++;
  end
  $display("tb_top:   %s: %0d entries ahead at the gate, %0d beats delivered", sector.name, ahead,
           beats);
  if (ahead >= QUEUE_NORMAL_ENTRIES || beats > 0) return OUT_OVERRUN;
  return status == FE_NOSYNC ? OUT_NOSYNC : OUT_TRUNC;
endfunction

function automatic void check_no_slot_outcome(tb_sector sector, string what);
  int expected = no_slot_outcome(sector);
  if (!sector.seen) return;
  check(expected >= 0, $sformatf("%s: model record of %s still held", what, sector.name));
  if (expected < 0) return;
  check_eq($sformatf("%s: %s outcome", what, sector.name),
           sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W], expected);
endfunction

// Overruns with their own entries behind sectors that keep every slot. The held sectors are
// released one by one, and the last follower reaches the head before its front-end report.
task automatic test_overrun_no_slot();
  tb_zone zone = default_zone(2.2);
  tb_sector hopeless[$];
  tb_sector followers[$];
  metric_counters_t counters;
  zone.gbud = 1;
  zone.lbud = 1;
  open_track(2.2);
  setup_read(zone);
  metric_interval_start();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, (32'h1 << `WP_IRQ_HOLD) | (32'h1 << `WP_IRQ_OVERRUN));

  hold_fill_slots(zone, 700, hopeless);
  send_no_slot_followers(zone, followers);
  foreach (followers[i]) followers[i].outcomes_allowed = 8'h10;
  release_hopeless(hopeless, "overrun_no_slot");
  send_sector(zone, "after_no_slot", 1);
  drain(60000);

  // Show that the last follower waited at the head for its own report
  if (followers[1].seen && followers[2].seen) begin
    $display("tb_top:   overrun_no_slot: %s left at cycle %0d, %s reported at %0d, left at %0d",
             followers[1].name, followers[1].last_cycle, followers[2].name,
             followers[2].done_cycle, followers[2].last_cycle);
    check(followers[2].done_cycle > followers[1].last_cycle,
          "last follower at the head of the queue before its front-end report");
  end
  foreach (followers[i]) check_no_slot_outcome(followers[i], "overrun_no_slot");
  foreach (hopeless[i])
  if (hopeless[i].seen) check(!hopeless[i].status_seen[`WP_TU_CUT_BIT],
                              $sformatf("%s kept its slot without a cut", hopeless[i].name));
  check_eq("no cut action while every slot was kept", u_dut.u_tb_top_mon.cut_cycles.size(), 0);
  check_release_after_front_end("overrun_no_slot");
  check_counters("overrun_no_slot", counters);
endtask

// A flush while sectors keep every slot and overruns with their own entries wait, the last of
// them still on the media. Every sector in the queue leaves flushed and the hold is cleared.
task automatic test_flush_no_slot();
  tb_zone zone = default_zone(2.2);
  tb_sector hopeless[$];
  tb_sector followers[$];
  metric_counters_t counters;
  logic [31:0] status;
  longint flush_cycle;
  zone.gbud = 1;
  zone.lbud = 1;
  open_track(2.2);
  setup_read(zone);
  metric_interval_start();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, (32'h1 << `WP_IRQ_OVERRUN) | (32'h1 << `WP_IRQ_FLUSH));
  hold_fill_slots(zone, 720, hopeless);
  send_no_slot_followers(zone, followers);
  foreach (hopeless[i]) hopeless[i].outcomes_allowed = 8'h20;
  foreach (followers[i]) followers[i].outcomes_allowed = 8'h20;
  wait_held(hopeless[0], 20000, "flush_no_slot");

  // Flush with the hold still enabled
  flush_cycle = bus.cycle;
  apb.write(REG_CTRL, (32'h1 << CTRL_HOLD_EN) | (32'h1 << CTRL_FLUSH));
  repeat (4) @(negedge clk);
  apb.read(REG_STATUS, status);
  check_eq("STATUS.HELD clear after the flush", status[STATUS_HELD], 1'b0);
  fw.expect_command(OP_RELEASE, 0, 0, 1, "RELEASE after the flush");
  drain(60000);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, "FLUSH interrupt",
                  32'h1 << `WP_IRQ_FLUSH);
  check_flushed_packets("flush_no_slot", flush_cycle);
  if (followers[2].seen)
    check(followers[2].done_cycle > flush_cycle, "last follower reported after the flush");

  // Show that the sectors after the flush take the cleared slots
  apb.write(REG_CTRL, 32'h0);
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("after_flush_%0d", i), 1);
  drain(40000);
  check_release_after_front_end("flush_no_slot");
  check_counters("flush_no_slot", counters);
endtask

// A flush while the sink is stalled and the queue ends in a run of overruns, the newest of
// them still on the media. Later gates join the run and leave behind the flushed sectors as
// overruns.
task automatic test_flush_overrun_run();
  tb_zone zone = default_zone(2.2);
  tb_sector late[QUEUE_LATE_GATES];
  metric_counters_t counters;
  longint flush_cycle;
  int total = QUEUE_NORMAL_GATES + QUEUE_LATE_GATES;
  open_track(2.2);
  setup_read(zone);
  metric_interval_start();
  apb.write(REG_IRQ_ENABLE, (32'h1 << `WP_IRQ_OVERRUN) | (32'h1 << `WP_IRQ_FLUSH));
  sink.stall_from  = bus.cycle;
  sink.stall_until = 64'h7FFF_FFFF_FFFF;
  for (int i = 0; i < QUEUE_NORMAL_GATES; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("queued_%0d", i));
    sector.outcomes_allowed = 8'h20;
    place_sector(sector);
  end

  // Flush in the middle of the newest sector of the run
  wait_gate_count(QUEUE_NORMAL_GATES, 80000);
  repeat (400) @(negedge clk);
  check(formatter.records_seen == QUEUE_NORMAL_GATES - 1, $sformatf(
        "newest sector of the run on the media at the flush (%0d front-end reports)",
        formatter.records_seen));
  check(bus.m_axis_tvalid === 1'b1, "first packet waiting on m_axis with TREADY low");
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_OVERRUN, "OVERRUN before the flush",
                  32'h1 << `WP_IRQ_OVERRUN);
  flush_cycle = bus.cycle;
  apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);

  // Gates after the flush find the queue still full of flushed packets
  for (int i = 0; i < QUEUE_LATE_GATES; i++) begin
    late[i] = make_sector(zone, $sformatf("after_flush_%0d", i));
    late[i].outcomes_allowed = 8'h10;
    place_sector(late[i]);
  end
  wait_gate_count(total, 20000);
  while (formatter.records_seen < total && bus.cycle < flush_cycle + 20000) @(negedge clk);
  repeat (200) @(negedge clk);
  sink.stall_from = -1;
  drain(60000);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, "FLUSH interrupt",
                  32'h1 << `WP_IRQ_FLUSH);
  check_flushed_packets("flush_overrun_run", flush_cycle, 0);
  check_eq("packets of the gates after the flush", count_outcome(OUT_OVERRUN), QUEUE_LATE_GATES);

  // Show that the queue works again once it has drained
  send_sector(zone, "after_drain", 1);
  drain(20000);
  check_release_after_front_end("flush_overrun_run");
  check_counters("flush_overrun_run", counters);
endtask

// Leave the hopeless sectors time to finish before the next gate
function automatic void queue_spacing();
  tb_track_skip(longint'($ceil(real'(QUEUE_SPACING_CYCLES) * 4.0 / track_ratio)), 1, sector_seed);
endfunction

// Front-end reports of sectors that wait for a slot while every slot is kept: a gate over blank
// track with another gate close behind it, gates dropped just after their marks, and a last
// follower still on the media when the held sectors are released
task automatic test_no_slot_reports();
  tb_zone zone = default_zone(2.2);
  tb_sector hopeless[$];
  tb_sector followers[$];
  tb_sector sector;
  int drop_cycles[3] = '{55, 70, 100};
  metric_counters_t counters;
  zone.gbud = 1;
  zone.lbud = 1;
  open_track(2.2);
  setup_read(zone);
  metric_interval_start();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, (32'h1 << `WP_IRQ_HOLD) | (32'h1 << `WP_IRQ_OVERRUN));
  hold_fill_slots(zone, 740, hopeless);

  // Blank gate, then a sector 34 cycles behind it
  queue_spacing();
  send_empty_gate(zone, "blank_waiting", 150);
  followers.push_back(formatter.schedule[$]);
  sector = make_sector(zone, "behind_blank");
  sector.outcomes_allowed = 8'h10;
  place_sector(sector, 34);
  followers.push_back(sector);

  // Gates dropped soon after their marks
  foreach (drop_cycles[i]) begin
    sector = make_sector(zone, $sformatf("dropped_at_%0d", drop_cycles[i]));
    sector.outcomes_allowed = 8'h1C;
    place_sector(sector);
    sector.fall_cycle = sector.rise_cycle + drop_cycles[i];
    followers.push_back(sector);
  end
  sector = make_sector(zone, "no_slot_last");
  sector.outcomes_allowed = 8'h10;
  place_sector(sector);
  followers.push_back(sector);
  wait_gate_count(QUEUE_HOPELESS + followers.size(), 60000);
  repeat (300) @(negedge clk);
  check(formatter.records_seen == QUEUE_HOPELESS + followers.size() - 1, $sformatf(
        "last follower still on the media (%0d front-end reports)", formatter.records_seen));

  release_hopeless(hopeless, "no_slot_reports");
  send_sector(zone, "after_reports", 1);
  drain(60000);
  foreach (followers[i]) check_no_slot_outcome(followers[i], "no_slot_reports");
  check_eq("no cut action while every slot was kept", u_dut.u_tb_top_mon.cut_cycles.size(), 0);
  check_release_after_front_end("no_slot_reports");
  check_counters("no_slot_reports", counters);
endtask

// A flush while a gate over blank track waits for a slot, before its no-sync report. The
// waiting sector is cleared and leaves flushed after its report, and the next gates take slots.
task automatic test_flush_waiting();
  tb_zone zone = default_zone(2.2);
  tb_sector hopeless[$];
  tb_sector blank;
  metric_counters_t counters;
  longint flush_cycle;
  zone.gbud = 1;
  zone.lbud = 1;
  open_track(2.2);
  setup_read(zone);
  metric_interval_start();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_FLUSH);
  hold_fill_slots(zone, 760, hopeless);
  foreach (hopeless[i]) hopeless[i].outcomes_allowed = 8'h20;
  queue_spacing();
  send_empty_gate(zone, "blank_flushed", 800);
  blank = formatter.schedule[$];
  blank.outcomes_allowed = 8'h20;

  // Flush early in the blank gate
  wait_held(hopeless[0], 20000, "flush_waiting");
  wait_gate_count(QUEUE_HOPELESS + 1, 60000);
  repeat (100) @(negedge clk);
  check(formatter.records_seen == QUEUE_HOPELESS, $sformatf(
        "blank gate not yet reported at the flush (%0d front-end reports)", formatter.records_seen));
  flush_cycle = bus.cycle;
  apb.write(REG_CTRL, (32'h1 << CTRL_HOLD_EN) | (32'h1 << CTRL_FLUSH));
  drain(60000);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, "FLUSH interrupt",
                  32'h1 << `WP_IRQ_FLUSH);
  check_flushed_packets("flush_waiting", flush_cycle);
  if (blank.seen) check(blank.done_cycle > flush_cycle, "blank gate reported after the flush");

  // Show that the next gates take the cleared slots
  apb.write(REG_CTRL, 32'h0);
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("after_flush_%0d", i), 1);
  drain(40000);
  check_release_after_front_end("flush_waiting");
  check_counters("flush_waiting", counters);
endtask

// Place pairs of a sector whose gate is dropped in mid-codeword and a gate that rises over the
// rest of its media, timed so that the dropped sector's front-end report sweeps across the
// second gate's rising edge. The second gate finds no preamble.
task automatic report_edge_pairs(tb_zone zone, string prefix, int latency, bit [7:0] dropped_mask,
                                 bit [7:0] early_mask, ref tb_sector dropped_list[$],
                                 ref tb_sector early_list[$]);
  for (int offset = -3; offset <= 3; offset++) begin
    tb_sector dropped = make_sector(zone, $sformatf("%s_dropped_%0d", prefix, offset + 3));
    tb_sector early;
    dropped.outcomes_allowed = dropped_mask;
    place_sector(dropped);
    dropped.fall_cycle = dropped.rise_cycle + 600;
    send_empty_gate(zone, $sformatf("%s_early_%0d", prefix, offset + 3), 150);
    early = formatter.schedule[$];
    early.rise_cycle = dropped.fall_cycle + latency + offset;
    early.fall_cycle = early.rise_cycle + 150;
    early.outcomes_allowed = early_mask;
    dropped_list.push_back(dropped);
    early_list.push_back(early);
  end
endtask

function automatic void check_edge_distances(string what, ref tb_sector dropped_list[$],
                                             ref tb_sector next_list[$]);
  int nearest = 1000;
  string line = "";
  foreach (dropped_list[i]) begin
    longint distance;
    if (!next_list[i].registered || dropped_list[i].record < 0) continue;
    distance = next_list[i].gate_cycle - dropped_list[i].done_cycle;
    line = {line, $sformatf(" %0d", distance)};
    if (distance < 0) distance = -distance;
    if (distance < nearest) nearest = int'(distance);
  end
  $display("tb_top:   %s: next gate edge minus dropped sector's report, in cycles:%s", what, line);
  check(nearest == 0, $sformatf("%s: a report met the next gate edge (nearest %0d cycles)", what,
                                nearest));
endfunction

// Front-end reports of dropped gates in the cycles around the next gate's rising edge, first
// with free slots (the dropped sector leaves truncated) and then with every slot kept under
// hold (it leaves as an overrun)
task automatic test_report_edge();
  tb_zone zone = default_zone(2.2);
  tb_sector probe;
  tb_sector hopeless[$];
  tb_sector dropped_list[$];
  tb_sector early_list[$];
  metric_counters_t counters;
  longint fall_bus;
  int latency;
  int gates_before;
  zone.gbud = 1;
  zone.lbud = 1;
  open_track(2.2);
  setup_read(zone);
  metric_interval_start();
  apb.write(REG_IRQ_ENABLE, (32'h1 << `WP_IRQ_HOLD) | (32'h1 << `WP_IRQ_OVERRUN));

  // Measure the report latency of a gate dropped in mid-codeword
  probe = make_sector(zone, "probe");
  place_sector(probe);
  probe.fall_cycle = probe.rise_cycle + 600;
  probe.outcomes_allowed = 8'h08;
  drain(20000);
  fall_bus = probe.gate_cycle + (probe.fall_cycle - probe.rise_cycle);
  latency = int'(probe.done_cycle - fall_bus);
  $display("tb_top:   report_edge: report %0d cycles after the gate falls", latency);

  // The formatter keeps a gate low for at least 32 cycles
  check(latency >= 35 && latency < 400, $sformatf(
        "report latency of %0d cycles leaves room for a legal gap", latency));
  if (latency < 35 || latency >= 400) return;

  // Free slots, the dropped sector leaves truncated
  report_edge_pairs(zone, "free", latency, 8'h08, 8'h0C, dropped_list, early_list);
  send_sector(zone, "after_free_pairs", 1);
  drain(60000);
  check_edge_distances("report_edge with free slots", dropped_list, early_list);

  // Close the counter interval, because the model keeps only the last 32 front-end records
  check_counters("report_edge with free slots", counters);

  // Every slot kept, the dropped sector leaves as an overrun
  dropped_list.delete();
  early_list.delete();
  gates_before = formatter.gate_count;
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  hold_fill_slots(zone, 780, hopeless);
  queue_spacing();
  report_edge_pairs(zone, "kept", latency, 8'h10, 8'h1C, dropped_list, early_list);
  wait_gate_count(gates_before + QUEUE_HOPELESS + 2 * dropped_list.size(), 80000);
  repeat (300) @(negedge clk);
  release_hopeless(hopeless, "report_edge");
  apb.write(REG_CTRL, 32'h0);
  send_sector(zone, "after_kept_pairs", 1);
  drain(60000);
  check_edge_distances("report_edge with every slot kept", dropped_list, early_list);
  foreach (dropped_list[i]) begin
    check_no_slot_outcome(dropped_list[i], "report_edge");
    check_no_slot_outcome(early_list[i], "report_edge");
  end
  check_release_after_front_end("report_edge");
  check_counters("report_edge with every slot kept", counters);
endtask

// A RELEASE that frees a slot while a gate over blank track waits for one. Every round keeps
// all four slots with sectors that end not converged, raises the blank gate, and releases the
// held sector with its command timed against the gate's predicted no-sync report, in steps of
// 12 cycles from before the gate falls to just after the report. A new sector beyond repair
// then takes the freed slot for the next round.
task automatic test_release_report();
  tb_zone zone = default_zone(2.2);
  tb_sector probe;
  tb_sector hopeless[$];
  tb_sector blanks[$];
  tb_sector sector;
  longint report_cycle;
  int latency;
  int expected;
  int round = 0;
  zone.gbud = 1;
  zone.lbud = 1;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);

  // Measure the report latency of a blank gate
  send_empty_gate(zone, "blank_probe", 150);
  probe = formatter.schedule[$];
  drain(10000);
  latency = int'(probe.done_cycle - (probe.gate_cycle + probe.fall_cycle - probe.rise_cycle));
  $display("tb_top:   release_report: blank gate reported %0d cycles after it falls", latency);
  check(latency >= 0 && latency < 400, $sformatf("blank report latency %0d in range", latency));
  if (latency < 0 || latency >= 400) return;

  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  hold_fill_slots(zone, 800, hopeless);
  for (int offset = -190; offset <= 8; offset += 12) begin
    tb_sector blank;
    queue_spacing();
    send_empty_gate(zone, $sformatf("blank_%0d", round), 150);
    blank = formatter.schedule[$];
    blanks.push_back(blank);
    wait_gate_count(1 + hopeless.size() + blanks.size(), 60000);
    wait_held(hopeless[round], 20000, "release_report");
    apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_HOLD);

    // Start the command so that its access phase ends near the predicted report
    report_cycle = blank.gate_cycle + (blank.fall_cycle - blank.rise_cycle) + latency;
    check(bus.cycle < report_cycle + offset - 2, $sformatf(
          "release_report: round %0d reaches its command cycle in time", round));
    while (bus.cycle < report_cycle + offset - 2) @(negedge clk);
    fw.expect_command(OP_RELEASE, 0, 0, 0, $sformatf("release_report: RELEASE of %s",
                                                     hopeless[round].name));
    round++;

    // Fix the blank gate's outcome while the model still holds its record
    while (blank.record < 0 && bus.cycle < report_cycle + 2000) @(negedge clk);
    expected = no_slot_outcome(blank);
    check(expected >= 0, $sformatf("release_report: %s reported", blank.name));
    if (expected >= 0) blank.outcomes_allowed = 8'h1 << expected;

    // Take the freed slot with another sector beyond repair, once the command is done
    sector = make_sector(zone, $sformatf("hopeless_%0d", hopeless.size()));
    damage_sector(zone, 1200, 800 + hopeless.size());
    sector.outcomes_allowed = 8'h02;
    place_sector(sector, 400);
    hopeless.push_back(sector);
  end

  // Release the rest and show that a later sector decodes
  for (int i = round; i < hopeless.size(); i++) begin
    wait_held(hopeless[i], 20000, "release_report");
    apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_HOLD);
    fw.expect_command(OP_RELEASE, 0, 0, 0, $sformatf("release_report: RELEASE of %s",
                                                     hopeless[i].name));
  end
  apb.write(REG_CTRL, 32'h0);
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("after_rounds_%0d", i), 1);
  drain(60000);
  check_release_after_front_end("release_report");
endtask

task automatic dispatch_queue(string name, output bit known);
  known = 1;
  case (name)
    "overrun_no_slot": test_overrun_no_slot();
    "flush_no_slot": test_flush_no_slot();
    "flush_overrun_run": test_flush_overrun_run();
    "no_slot_reports": test_no_slot_reports();
    "flush_waiting": test_flush_waiting();
    "report_edge": test_report_edge();
    "release_report": test_release_report();
    default: known = 0;
  endcase
endtask

function automatic void queue_selection(ref string ci_set[$], ref string more_set[$]);
  ci_set.push_back("overrun_no_slot");
  ci_set.push_back("flush_no_slot");
  ci_set.push_back("flush_overrun_run");
  ci_set.push_back("no_slot_reports");
  ci_set.push_back("flush_waiting");
  ci_set.push_back("report_edge");
  more_set.push_back("release_report");
endfunction
