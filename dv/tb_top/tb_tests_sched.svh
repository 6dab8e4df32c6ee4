// Scheduler and recovery tests

// Print the global iterations of the sectors with a codeword
function automatic int report_iterations(string what);
  int histogram[8];
  int most = 0;
  string line = "";
  foreach (histogram[g]) histogram[g] = 0;
  foreach (scoreboard.done[i]) begin
    tb_sector sector = scoreboard.done[i];
    int glob;
    if (!sector.seen) continue;
    glob = int'(sector.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
    histogram[glob]++;
    if (glob > most) most = glob;
  end
  foreach (histogram[g]) if (histogram[g] != 0) line = {line, $sformatf(" G%0d:%0d", g, histogram[g])};
  $display("tb_top:   %s: sectors by global iterations%s", what, line);
  return most;
endfunction

function automatic int count_outcome(int outcome);
  int count = 0;
  foreach (scoreboard.done[i])
  if (scoreboard.done[i].seen && scoreboard.done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == outcome)
    count++;
  return count;
endfunction

// Wait for the HOLD interrupt and check STATUS against the held sector
task automatic expect_held(tb_sector sector, string what);
  logic [31:0] status;
  wait_irq(200000);
  apb.read(REG_STATUS, status);
  check(status[STATUS_HELD] === 1'b1, {what, ": STATUS.HELD set"});
  check_eq({what, ": held sequence number"}, status[STATUS_SEQ_LSB+:8], sector.seq);
  apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_HOLD);
endtask

// Noisy 512-byte sectors at the full sector rate with TREADY low on a fifth of the cycles
task automatic test_noisy_512();
  tb_zone zone = default_zone(2.2);
  int most;
  open_track(2.2, CH_TANH, 1.5, 0, 21.0, 0.10, 0.15);
  setup_read(zone);
  sink.ready_percent = 80;
  for (int i = 0; i < 6; i++) send_sector(zone, $sformatf("noisy_%0d", i));
  drain(150000);
  most = report_iterations("noisy_512");
  check(most >= 2, $sformatf("some sector needed several global iterations (most %0d)", most));
  check_cuts("noisy_512");
endtask

// Retry hold: a held sector blocks the release until RELEASE
task automatic test_hold_release();
  tb_zone zone = default_zone(2.2);
  tb_sector failing;
  int left;
  zone.gbud = 2;
  zone.lbud = 3;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  fw.expect_command(OP_RELEASE, 0, 0, 1, "RELEASE with no sector held");

  // Hold a hopeless sector with two clean sectors behind it
  failing = make_sector(zone, "failing");
  damage_sector(zone, 1200, 31);
  failing.outcomes_allowed = 8'h02;
  place_sector(failing);
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("behind_%0d", i), 1);
  expect_held(failing, "hold_release");
  wait_gate_count(3, 20000);
  repeat (4000) @(negedge clk);
  left = scoreboard.packets_seen;
  check_eq("nothing leaves while the head sector is held", left, 0);
  fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE of the held sector");
  drain(60000);
  if (failing.seen)
    check_eq("released sector leaves with G at the budget",
             failing.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], zone.gbud);
endtask

// RETRY with the retry set while five followers wait and a 4 KiB zone is armed
task automatic test_hold_retry();
  tb_zone zone = default_zone(2.2);
  tb_zone retry = default_zone(2.2);
  tb_zone long_zone = zone_4k(2.2);
  tb_sector failing;
  zone.gbud = 2;
  zone.lbud = 3;
  long_zone.ebank = 1;
  open_track(2.2);
  load_code_file("tests/cases/code_4k.code", 1);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);

  // Hold a hopeless sector with five clean followers
  failing = make_sector(zone, "retried");
  damage_sector(zone, 1200, 41);
  failing.outcomes_allowed = 8'h02;
  place_sector(failing);
  for (int i = 0; i < 5; i++) send_sector(zone, $sformatf("follower_%0d", i), 1);
  expect_held(failing, "hold_retry");
  wait_gate_count(6, 40000);
  repeat (6000) @(negedge clk);

  // Arm a 4 KiB zone and retry with other tuning
  retry.gbud = 3;
  retry.lbud = 9;
  retry.pmem = 48;
  retry.sdec = 6;
  foreach (retry.ddnp_weight[c]) retry.ddnp_weight[c] = 24;
  fw.program_retry(retry);
  fw.program_and_commit(long_zone);
  failing.tune = retry;
  failing.retried = 1;
  fw.expect_command(OP_RETRY, 0, 0, 0, "RETRY of the held sector");
  expect_held(failing, "hold_retry after the retry");
  fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE after the retry");
  drain(80000);
  if (failing.seen) begin
    check_eq("retried sector keeps its 512-byte length", failing.data_seen.size(), 64);
    check_eq("retried sector runs the retry budget",
             failing.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], retry.gbud);
  end
endtask

// With hold on, the cut takes the oldest sector that is not held. The followers are damaged
// beyond repair, so each runs its whole budget of seven global iterations whatever its seed, and
// the four working slots fill while the first sector is held.
task automatic test_hold_cut();
  tb_zone zone = default_zone(2.2);
  tb_zone hard = default_zone(2.2);
  tb_sector failing;
  logic [31:0] status;
  longint release_cycle;
  int cuts_while_held = 0;
  sector_seed = 600;
  zone.gbud = 2;
  zone.lbud = 3;
  hard.gbud = 7;
  hard.lbud = 15;
  hard.lead = 300;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  failing = make_sector(zone, "held");
  damage_sector(zone, 1200, 51);
  failing.outcomes_allowed = 8'h02;
  place_sector(failing);
  expect_held(failing, "hold_cut");

  // Stream hard sectors behind the held one
  fw.program_and_commit(hard);
  for (int i = 0; i < 5; i++) begin
    tb_sector sector = make_sector(hard, $sformatf("hard_%0d", i));
    damage_sector(hard, 1200, 610 + i);
    place_sector(sector);
  end
  wait_gate_count(6, 40000);
  repeat (12000) @(negedge clk);
  apb.write(REG_CTRL, 32'h0);
  release_cycle = bus.cycle;
  fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE of the held sector");

  // Release followers that failed while the hold was still on
  for (int round = 0; round < 40 && scoreboard.outstanding() > 0; round++) begin
    repeat (2000) @(negedge clk);
    apb.read(REG_STATUS, status);
    if (status[STATUS_HELD] === 1'b1)
      fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE of a follower held before the hold ended");
  end
  drain(200000);
  if (failing.seen) check(!failing.status_seen[`WP_TU_CUT_BIT], "held sector never cut");
  void'(report_iterations("hold_cut"));
  check_cuts("hold_cut");
  foreach (u_dut.u_tb_top_mon.cut_cycles[i])
  if (u_dut.u_tb_top_mon.cut_cycles[i] + reset_cycle < release_cycle) cuts_while_held++;
  check(cuts_while_held > 0, $sformatf("a cut acted while a sector was held (%0d cut actions)",
                                       cuts_while_held));
endtask

// Block-coded MTR sectors read through a codebook bank reloaded with the other codebook
task automatic test_mtr_invalid();
  tb_zone zone = default_zone(2.2);
  int book_a;
  int invalid = 0;
  tb_sector sector;
  zone.nb = 20;
  zone.mb = 4;
  zone.bc_en = 1;
  zone.bc_m = 6;
  zone.bc_n = 8;
  zone.coded = ((4096 + 5) / 6) * 8;
  zone.bt_en = 1;
  zone.bt_len = 8;
  zone.pre_en = 1;
  open_track(2.2);
  load_code_file("tests/cases/code_mtr.code", 0);
  code_nb[0] = zone.nb;
  load_branch_file("tests/cases/mtr_branch.bt", 0);
  load_codebook_file("tests/cases/mtr_a.cb", 0);
  book_a = bank_book[0];
  load_codebook_file("tests/cases/mtr_b.cb", 0);
  fw.program_and_commit(zone);

  // Sectors written with the loaded codebook and with the earlier one
  send_sector(zone, "book_b_clean", 1);
  sector = make_sector(zone, "book_a_clean", 0, book_a);
  place_sector(sector);
  sector = make_sector(zone, "book_a_damaged", 0, book_a);
  damage_sector(zone, 1200, 61);
  place_sector(sector);
  send_sector(zone, "book_b_after", 1);
  drain(80000);
  foreach (scoreboard.done[i])
  if (scoreboard.done[i].seen && scoreboard.done[i].status_seen[`WP_TU_INVALID_BIT]) invalid++;
  check(invalid >= 2, $sformatf("sectors from the earlier codebook flagged invalid (%0d)", invalid));
endtask

// Recovery cases in one stream, with clean sectors before, between and after
task automatic test_recovery_traffic();
  tb_zone zone = default_zone(2.2);
  tb_sector sector;
  int primary = zone.pre_len;
  zone.gbud = 2;
  zone.lbud = 3;
  zone.ta_thr = 30;
  zone.ta_ext = 16;
  open_track(2.2, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.0, 1, 12.0);
  setup_read(zone);
  sink.ready_percent = 80;
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("lead_%0d", i), 1);

  // Thermal asperity in the middle of a sector
  sector = make_sector(zone, "asperity");
  place_sector(sector, GAP_CYCLES, 0, 1.5);
  send_sector(zone, "after_asperity", 1);

  // Primary mark damaged beyond the tolerance
  sector = make_sector(zone, "backup_only");
  for (int i = 0; i < 6; i++) tb_sector_flip(primary + 2 * i);
  sector.exact = 1;
  place_sector(sector);
  send_sector(zone, "after_backup", 1);

  // A sector that never converges
  sector = make_sector(zone, "hopeless");
  damage_sector(zone, 1200, 71);
  sector.outcomes_allowed = 8'h02;
  place_sector(sector);
  send_sector(zone, "after_hopeless", 1);

  // Read gate dropped in the middle of the codeword
  sector = make_sector(zone, "dropped");
  place_sector(sector);
  sector.fall_cycle = (sector.rise_cycle + sector.fall_cycle) / 2;
  sector.outcomes_allowed = 8'h08;
  for (int i = 0; i < 3; i++) send_sector(zone, $sformatf("tail_%0d", i), 1);
  drain(150000);

  // Flags of the special sectors
  foreach (scoreboard.done[i]) begin
    tb_sector done = scoreboard.done[i];
    if (!done.seen) continue;
    if (done.name == "asperity") check(done.status_seen[`WP_TU_TA_BIT], "TA flag of the asperity");
    if (done.name == "backup_only")
      check(done.status_seen[`WP_TU_BACKUP_BIT], "backup flag of the missed primary");
  end
  check_eq("every read gate gave one packet", scoreboard.done.size(), 12);
endtask

// Overruns of both sector sizes across a zone change under long backpressure. With the
// sink stalled, the cut keeps freeing working slots, so overruns start only once the order
// queue holds its twelve normal entries. Sixteen 512-byte gates therefore end in a run of
// overruns that the two 4 KiB gates join.
task automatic test_overrun_sizes();
  tb_zone short_zone = default_zone(2.2);
  tb_zone long_zone = zone_4k(2.2);
  int overruns_small = 0;
  int overruns_large = 0;
  int small_gates = 16;
  long_zone.ebank = 1;
  open_track(2.2);
  load_code_file("tests/cases/code_4k.code", 1);
  setup_read(short_zone);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_OVERRUN);
  sink.stall_from  = bus.cycle;
  sink.stall_until = 64'h7FFF_FFFF_FFFF;
  for (int i = 0; i < small_gates; i++) begin
    tb_sector sector = make_sector(short_zone, $sformatf("stalled_512_%0d", i));
    sector.outcomes_allowed = 8'h13;
    place_sector(sector);
  end
  wait_gate_count(small_gates, 80000);
  fw.program_and_commit(long_zone);
  for (int i = 0; i < 2; i++) begin
    tb_sector sector = make_sector(long_zone, $sformatf("stalled_4k_%0d", i));
    sector.outcomes_allowed = 8'h13;
    place_sector(sector);
  end
  wait_gate_count(small_gates + 2, 60000);
  repeat (2000) @(negedge clk);
  check(bus.irq === 1'b1, "OVERRUN interrupt raised");
  sink.stall_from = -1;
  drain(200000);
  foreach (scoreboard.done[i])
  if (scoreboard.done[i].seen &&
      scoreboard.done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_OVERRUN) begin
    if (scoreboard.done[i].zone.size4k) overruns_large++;
    else overruns_small++;
  end
  $display("tb_top:   %0d overruns of 512 bytes, %0d of 4 KiB", overruns_small, overruns_large);
  check(overruns_small > 0 && overruns_large > 0,
        "overruns of both sector sizes recorded across the zone change");
  check_release_after_front_end("overrun_sizes");
endtask

// Every release starts after its sector's front-end done report, runs of overruns included
function automatic void check_release_after_front_end(string what);
  int early = 0;
  foreach (u_dut.u_tb_top_mon.rel_cycles[i]) begin
    longint released = u_dut.u_tb_top_mon.rel_cycles[i];
    int seq = u_dut.u_tb_top_mon.rel_seq[i];
    bit known = i < u_dut.u_tb_top_mon.fe_done_cycles.size();
    longint done = known ? u_dut.u_tb_top_mon.fe_done_cycles[i] : -1;
    if (known && done < released) continue;
    early++;
    if (early <= 4)
      $display("tb_top:   %s: release of sequence %0d (%s) accepted at cycle %0d, front-end done %s",
               what, seq, u_dut.u_tb_top_mon.rel_zero_seen[i] ? "zero payload" : "payload",
               released, known ? $sformatf("at cycle %0d", done) : "not yet reported");
  end
  check(early == 0, $sformatf("%s: %0d releases accepted before their front-end done report",
                              what, early));
endfunction

// A held sector retried twice with growing retry sets, then released
task automatic test_retry_repeat();
  tb_zone zone = default_zone(2.2);
  tb_zone first = default_zone(2.2);
  tb_zone second = default_zone(2.2);
  tb_sector held;
  zone.gbud = 1;
  zone.lbud = 2;
  first.gbud = 1;
  first.lbud = 4;
  second.gbud = 2;
  second.lbud = 6;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  held = make_sector(zone, "retried_twice");
  damage_sector(zone, 1200, 91);
  held.outcomes_allowed = 8'h02;
  held.retried = 1;
  held.tune = second;
  place_sector(held);
  expect_held(held, "retry_repeat");

  // Each failed retry holds the sector again
  fw.program_retry(first);
  fw.expect_command(OP_RETRY, 0, 0, 0, "first RETRY");
  expect_held(held, "retry_repeat after the first retry");
  fw.program_retry(second);
  fw.expect_command(OP_RETRY, 0, 0, 0, "second RETRY");
  expect_held(held, "retry_repeat after the second retry");
  fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE after the second retry");
  drain(60000);
  fw.expect_command(OP_RELEASE, 0, 0, 1, "RELEASE with nothing held");
  if (held.seen) begin
    check_eq("G of the last retry alone", held.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
             second.gbud);
    check_eq("L of the last retry alone", held.status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W],
             second.lbud);
  end
endtask

// RETRY and RELEASE with nothing held, after reset and around a flush
task automatic test_retry_pslverr();
  tb_zone zone = default_zone(2.2);
  tb_sector held;
  logic [31:0] data;
  bit error;
  bit done;
  zone.gbud = 1;
  zone.lbud = 2;
  open_track(2.2);
  setup_read(zone);
  fw.expect_command(OP_RETRY, 0, 0, 1, "RETRY with nothing held");
  fw.expect_command(OP_RELEASE, 0, 0, 1, "RELEASE with nothing held");

  // Command in the first cycle after a reset
  @(negedge clk);
  bus.rst_n <= 1'b0;
  repeat (8) @(negedge clk);
  formatter.reset();
  scoreboard.reset();
  reset_cycle = bus.cycle + 1;
  bus.rst_n <= 1'b1;
  apb.access(1'b1, REG_CMD, fw.cmd_word(OP_RETRY), data, error, done, 1);
  check(done && error, "RETRY in the first cycle after reset ends with PSLVERR");
  fw.expect_command(OP_RELEASE, 0, 0, 1, "RELEASE just after reset");

  // Flush a held sector, then retry it
  open_track(2.2);
  fw.program_and_commit(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  held = make_sector(zone, "held_then_flushed");
  damage_sector(zone, 1200, 101);
  held.outcomes_allowed = 8'h20;
  place_sector(held);
  expect_held(held, "retry_pslverr");
  apb.write(REG_CTRL, (32'h1 << CTRL_HOLD_EN) | (32'h1 << CTRL_FLUSH));
  fw.expect_command(OP_RETRY, 0, 0, 1, "RETRY just after the flush of the held sector");
  drain(40000);
  fw.expect_command(OP_RETRY, 0, 0, 1, "RETRY after the held sector left flushed");
  send_sector(zone, "after_flush", 1);
  drain(40000);
endtask

// RETRY issued while 512-byte sectors keep arriving at the full 2.2 Gb/s rate
task automatic test_retry_stream();
  tb_zone zone = default_zone(2.2);
  tb_zone retry = default_zone(2.2);
  tb_sector held;
  int followers = 8;
  int good = 0;
  zone.gbud = 2;
  zone.lbud = 3;
  retry.gbud = 2;
  retry.lbud = 6;
  retry.pmem = 48;
  open_track(2.2);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  fw.program_retry(retry);

  // A hopeless sector, then a run of followers at the sector rate
  held = make_sector(zone, "stream_held");
  damage_sector(zone, 1200, 111);
  held.outcomes_allowed = 8'h02;
  held.retried = 1;
  held.tune = retry;
  place_sector(held);
  for (int i = 0; i < followers; i++) begin
    tb_sector sector = make_sector(zone, $sformatf("stream_%0d", i));
    sector.outcomes_allowed = 8'h13;
    place_sector(sector);
  end

  // Retry as soon as the sector is held, with followers still arriving
  expect_held(held, "retry_stream");
  check(formatter.pending() > 0, $sformatf(
        "followers still arriving at the retry (%0d gates raised)", formatter.gate_count));
  fw.expect_command(OP_RETRY, 0, 0, 0, "RETRY with followers streaming");
  expect_held(held, "retry_stream after the retry");
  fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE after the retry");
  drain(200000);
  if (held.seen) begin
    check_eq("retried sector leaves first", held.index, 0);
    check_eq("retried sector runs the retry budget",
             held.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], retry.gbud);
  end
  foreach (scoreboard.done[i])
  if (scoreboard.done[i].seen &&
      scoreboard.done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_GOOD)
    good++;
  $display("tb_top:   retry_stream: %0d of %0d followers good, %0d overruns", good, followers,
           count_outcome(OUT_OVERRUN));
  check_eq("every read gate gave one packet", scoreboard.done.size(), followers + 1);
  check_cuts("retry_stream");
endtask

// A zone change to 4 KiB sectors takes effect on a gate while a 512-byte sector is held,
// then the held sector is retried
task automatic test_retry_zone_change();
  tb_zone zone = default_zone(2.2);
  tb_zone retry = default_zone(2.2);
  tb_zone long_zone = zone_4k(2.2);
  tb_sector held;
  tb_sector big;
  logic [31:0] data;
  zone.gbud = 2;
  zone.lbud = 3;
  retry.gbud = 3;
  retry.lbud = 8;
  retry.sdec = 6;
  long_zone.ebank = 1;
  open_track(2.2);
  load_code_file("tests/cases/code_4k.code", 1);
  setup_read(zone);
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_HOLD);
  held = make_sector(zone, "zone_held");
  damage_sector(zone, 1200, 121);
  held.outcomes_allowed = 8'h02;
  held.retried = 1;
  held.tune = retry;
  place_sector(held);
  send_sector(zone, "zone_follower", 1);
  expect_held(held, "retry_zone_change");

  // Make the 4 KiB zone active with a gate while the sector is held
  fw.program_and_commit(long_zone);
  big = make_sector(long_zone, "zone_4k");
  big.exact = 1;
  place_sector(big);
  wait_gate_count(3, 20000);
  repeat (20) @(negedge clk);
  apb.read(REG_STATUS, data);
  check_eq("the 4 KiB zone is active, nothing armed", data[STATUS_ARMED], 1'b0);
  apb.expect_read(REG_Z_FORMAT + ACTIVE_OFFSET, long_zone.word(REG_Z_FORMAT),
                  "active format after the zone change");
  fw.expect_command(OP_OPEN, TABLE_EDGE, 0, 1, "OPEN of the held sector's edge bank");

  // Retry during the 4 KiB sector, with the held sector's own format
  fw.program_retry(retry);
  fw.expect_command(OP_RETRY, 0, 0, 0, "RETRY after the zone change");
  expect_held(held, "retry_zone_change after the retry");
  fw.expect_command(OP_RELEASE, 0, 0, 0, "RELEASE after the retry");
  drain(120000);
  if (held.seen) begin
    check_eq("retried sector keeps its 512-byte length", held.data_seen.size(), 64);
    check_eq("retried sector runs the retry budget",
             held.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], retry.gbud);
  end
  check_eq("every read gate gave one packet", scoreboard.done.size(), 3);
endtask

// A zone whose MB exceeds the layers of the edge list in its bank, between good sectors. Bank 1
// holds the first two layers of the 512-byte code and the zone asks for four, so every decode of
// that sector ends with an edge-list error. Then bank 1 is loaded in full and the zone reads well.
// The channel carries a DC offset, so both zones take the tanh zone file with its baseline loop
// and the AFE scale it was tuned for.
task automatic test_edge_list_short();
  tb_zone good = new();
  tb_zone short_zone;
  tb_code code = new();
  tb_sector affected;
  logic [31:0] entries[$];
  logic [31:0] status;
  int layers = 0;
  bit refused;
  if (!good.load("tests/cases/zones/tanh_2200_512.zone")) return;
  check(good.blc_shift != 0, "the tanh zone turns the baseline loop on");
  check_eq("the tanh zone reads from edge bank 0", good.ebank, 0);
  short_zone = good.copy();
  short_zone.ebank = 1;
  open_track(2.2, CH_TANH, 1.5, 0, 30.0, 0.10, 0.15, 0.0, 0.0, 1, good.adc_scale);
  load_code_file("tests/cases/code_512.code", 0);

  // Load the first two layers of the code into bank 1
  void'(code.load("tests/cases/code_512.code"));
  foreach (code.columns[i]) begin
    if (layers == 2) break;
    entries.push_back(code.entry(i));
    if (code.layer_end[i]) layers++;
  end
  $display("tb_top:   loading %0d edges (two layers) of %s into edge bank 1", entries.size(),
           code.path);
  fw.load_table(TABLE_EDGE, 1, entries, code.param(), refused);
  check(!refused, "short edge list accepted into bank 1");

  // The media carry the full code, which the model uses for the layout
  bank_code[1] = wp_dpi_code_open(code.path);
  code_nb[1] = code.nb;
  apb.write(REG_IRQ_STATUS, 32'hFF);

  // Good, short, good, good, with zone changes between the sectors
  fw.program_and_commit(good);
  send_sector(good, "before_0", 1);
  wait_gate_count(1, 20000);
  fw.program_and_commit(short_zone);
  affected = make_sector(short_zone, "short_list");
  affected.model_check = 0;
  affected.outcomes_allowed = 8'h02;
  place_sector(affected);
  wait_gate_count(2, 20000);
  fw.program_and_commit(good);
  send_sector(good, "after_0", 1);
  send_sector(good, "after_1", 1);
  drain(60000);
  check_edge_list_error(affected, short_zone);
  apb.read(REG_IRQ_STATUS, status);
  check(status[`WP_IRQ_FAIL] === 1'b1, "FAIL interrupt after the edge-list error");

  // Load the whole code into bank 1, then read the zone again
  load_code_file("tests/cases/code_512.code", 1);
  fw.program_and_commit(short_zone);
  send_sector(short_zone, "full_list", 1);
  wait_gate_count(5, 20000);
  fw.program_and_commit(good);
  send_sector(good, "after_reload", 1);
  drain(60000);
endtask

// A zone whose NB does not match the edge list in its bank. Bank 1 holds the 4 KiB code, whose
// columns reach 95, and the zone keeps the 512-byte code's NB of 16. COMMIT accepts the zone, every
// decode of its sector ends with an edge-list error, and the sectors around it read well.
task automatic test_edge_list_nb();
  tb_zone good = default_zone(2.2);
  tb_zone narrow_zone = default_zone(2.2);
  tb_code code = new();
  tb_sector affected;
  logic [31:0] status;
  bit refused;
  narrow_zone.ebank = 1;
  open_track(2.2, CH_TANH, 1.5, 0, 30.0, 0.10, 0.15);
  load_code_file("tests/cases/code_512.code", 0);
  load_code_file("tests/cases/code_4k.code", 1);

  // The media carry the 512-byte code, which the model uses for the layout
  void'(code.load("tests/cases/code_512.code"));
  bank_code[1] = wp_dpi_code_open(code.path);
  code_nb[1] = code.nb;
  apb.write(REG_IRQ_STATUS, 32'hFF);

  // Good, mismatched, good
  fw.program_and_commit(good);
  send_sector(good, "before_0", 1);
  wait_gate_count(1, 20000);
  fw.program_zone(narrow_zone);
  fw.commit(refused);
  check(!refused, "COMMIT accepts a zone whose NB does not fit its edge list");
  affected = make_sector(narrow_zone, "narrow_nb");
  affected.model_check = 0;
  affected.outcomes_allowed = 8'h02;
  place_sector(affected);
  wait_gate_count(2, 20000);
  fw.program_and_commit(good);
  send_sector(good, "after_0", 1);
  drain(60000);
  check_edge_list_error(affected, narrow_zone);
  apb.read(REG_IRQ_STATUS, status);
  check(status[`WP_IRQ_FAIL] === 1'b1, "FAIL interrupt after the edge-list error");
  check_eq("every read gate gave one packet", scoreboard.done.size(), 3);

  // Give bank 1 back the 512-byte code for the tests that follow
  load_code_file("tests/cases/code_512.code", 1);
endtask

// Check a sector that met an edge-list error: not converged, LOCAL 0, UNSAT 4,095, its global
// budget, and the hard decisions of the last detector pass, which the model gives by replaying
// every global iteration with a local budget of zero
function automatic void check_edge_list_error(tb_sector sector, tb_zone zone);
  logic [`WP_TUSER_W-1:0] user = sector.status_seen;
  int words[9];
  int bad = 0;
  int seen;
  int result;
  if (!sector.seen) begin
    fail($sformatf("%s left no packet", sector.name));
    return;
  end
  check_eq($sformatf("%s outcome", sector.name), user[`WP_TU_OUT_LSB+:`WP_OUT_W], OUT_NOCONV);
  check_eq($sformatf("%s cut bit", sector.name), user[`WP_TU_CUT_BIT], 0);
  check_eq($sformatf("%s global iterations", sector.name), user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
           zone.gbud);
  check_eq($sformatf("%s local iterations", sector.name), user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], 0);
  check_eq($sformatf("%s UNSAT", sector.name), user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W], 4095);
  check_eq($sformatf("%s front-end beats match the model", sector.name), tb_compare_beats(
           sector.record), 0);
  zone.bind_words(words);
  result = tb_expect(sector.record, bank_code[zone.ebank], -1, -1, words, zone.scr_en,
                     zone.scr_seed, zone.user_bits(), 0, zone.gbud, 0);
  check(result >= 0, $sformatf("%s: model replay accepted the sector", sector.name));
  foreach (sector.data_seen[i])
  if (sector.data_seen[i] !== 64'(tb_expect_beat(i))) bad++;
  check(bad == 0, $sformatf(
        "%s data are the last detector pass's decisions (%0d beats differ)", sector.name, bad));
  bad = tb_compare_llr(sector.record, zone.nb * `WP_Z, seen);
  check(bad == 0 && seen == zone.nb * `WP_Z, $sformatf(
        "%s first-pass LLRs match the model (%0d of %0d differ)", sector.name, bad, seen));
endfunction
