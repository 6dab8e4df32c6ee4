// Back-end tests

// Print the global iteration counts of the finished sectors
function automatic void report_iterations(string what, output int most);
  int histogram[8];
  string line = "";
  most = 0;
  foreach (histogram[g]) histogram[g] = 0;
  foreach (done[i]) begin
    int glob;
    if (!done[i].seen || done[i].kind != KIND_CODEWORD) continue;
    glob = int'(done[i].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
    histogram[glob]++;
    if (glob > most) most = glob;
  end
  foreach (histogram[g])
  if (histogram[g] != 0) line = {line, $sformatf(" G%0d:%0d", g, histogram[g])};
  $display("tb_backend:   %s: sectors by global iterations%s", what, line);
endfunction

function automatic int count_outcome(int outcome);
  int count = 0;
  foreach (done[i])
  if (done[i].seen && done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == outcome) count++;
  return count;
endfunction

// Poll IRQ_STATUS until a cause is set
task automatic wait_irq(int cause, int max_cycles, string what);
  logic [31:0] status = 0;
  int waited = 0;
  while (!status[cause] && waited < max_cycles) begin
    repeat (64) @(negedge clk);
    waited += 64;
    apb.read(REG_IRQ_STATUS, status);
  end
  check(status[cause] === 1'b1, $sformatf("%s: interrupt cause %0d raised", what, cause));
endtask

task automatic clear_irq(int cause);
  apb.write(REG_IRQ_STATUS, 32'h1 << cause);
endtask

// Issue a scheduler command and check the answer
task automatic command_expect(logic [3:0] op, bit refused_expected, string what);
  bit refused;
  fw.command(op, 0, 0, refused);
  check(refused == refused_expected, $sformatf(
        "%s %s", what, refused_expected ? "refused" : "accepted"));
endtask

// Wait for a held sector and check STATUS against it
task automatic expect_held(tbb_sector sector, string what);
  logic [31:0] status;
  wait_irq(IRQ_HOLD, 200_000, what);
  apb.read(REG_STATUS, status);
  check(status[STATUS_HELD] === 1'b1, {what, ": STATUS.HELD set"});
  check_eq({what, ": HELD_SEQ"}, status[STATUS_SEQ_LSB+:8], sector.seq);
  clear_irq(IRQ_HOLD);
  held_ids.push_back(sector.id);
endtask

// Noiseless 512-byte and 4 KiB sectors back to back
task automatic test_clean();
  tbb_zone short_zone = zone_512();
  tbb_zone long_zone = zone_4k();
  load_codes();
  fw.program_and_commit(short_zone);
  for (int i = 0; i < 3; i++) send(make_sector(short_zone, $sformatf("clean_512_%0d", i)));
  wait_gates(3, 20_000);
  fw.program_and_commit(long_zone);
  for (int i = 0; i < 2; i++) send(make_sector(long_zone, $sformatf("clean_4k_%0d", i)));
  drain(100_000);
  foreach (done[i]) begin
    check(done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_GOOD, {done[i].name, " good"});
    check_eq({done[i].name, " one global iteration"},
             done[i].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], 1);
    check_eq({done[i].name, " one local iteration"},
             done[i].status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], 1);
  end
endtask

// Noisy 512-byte sectors at the full sector rate
task automatic test_noisy_512();
  real sigma = 10.5;
  tbb_zone zone = zone_512(sigma);
  int most;
  int cuts_in_decode;
  int cuts_in_pass;
  load_codes();
  fw.program_and_commit(zone);
  for (int i = 0; i < 10; i++) send(make_sector(zone, $sformatf("noisy_%0d", i), sigma));
  drain(120_000);
  report_iterations("noisy_512", most);
  check(most >= 2, $sformatf("some sector needed several global iterations (most %0d)", most));
  check_cuts("noisy_512", cuts_in_decode, cuts_in_pass);
endtask

// Cuts under buffer pressure, in a decode and in a detector pass
task automatic test_cut_pressure();
  real sigma = 12.0;
  tbb_zone zone = zone_512(sigma);
  int most;
  int cuts_in_decode;
  int cuts_in_pass;
  zone.gbud = 7;
  zone.lbud = 15;
  load_codes();
  fw.program_and_commit(zone);
  for (int i = 0; i < 14; i++) send(make_sector(zone, $sformatf("hard_%0d", i), sigma));
  drain(200_000);
  report_iterations("cut_pressure", most);
  check_cuts("cut_pressure", cuts_in_decode, cuts_in_pass);
  check(cuts_in_decode > 0, $sformatf("a cut acted during a decode (%0d)", cuts_in_decode));
  check(cuts_in_pass > 0, $sformatf("a cut acted during a detector pass (%0d)", cuts_in_pass));
endtask

// Long backpressure: overruns recorded in order, across a sector-size change
task automatic test_overrun();
  tbb_zone short_zone = zone_512(8.0);
  tbb_zone long_zone = zone_4k(8.0);
  int overruns_small = 0;
  int overruns_large = 0;
  logic [31:0] status;
  load_codes();
  fw.program_and_commit(short_zone);
  sink.stall_from  = bus.cycle;
  sink.stall_until = 64'h7FFF_FFFF_FFFF;
  for (int i = 0; i < 16; i++) send(make_sector(short_zone, $sformatf("stalled_512_%0d", i), 8.0));
  wait_gates(16, 60_000);
  fw.program_and_commit(long_zone);
  for (int i = 0; i < 3; i++) send(make_sector(long_zone, $sformatf("stalled_4k_%0d", i), 8.0));
  wait_gates(19, 60_000);
  repeat (2000) @(negedge clk);
  apb.read(REG_IRQ_STATUS, status);
  check(status[IRQ_OVERRUN] === 1'b1, "OVERRUN interrupt raised");
  sink.stall_from = -1;
  drain(200_000);
  foreach (done[i])
    if (done[i].seen && done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_OVERRUN) begin
      if (done[i].zone.size4k) overruns_large++;
      else overruns_small++;
    end
  $display("tb_backend:   overrun: %0d overruns of 512 bytes, %0d of 4 KiB", overruns_small,
           overruns_large);
  check(overruns_small > 0 && overruns_large > 0,
        "overruns of both sector sizes recorded across the zone change");
endtask

// Retry hold: hold, HOLD interrupt and RELEASE
task automatic test_hold_release();
  tbb_zone   zone = zone_512(14.0);
  tbb_zone   clean = zone_512();
  tbb_sector failing;
  load_codes();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  command_expect(OP_RELEASE, 1, "RELEASE with no sector held");
  fw.program_and_commit(zone);
  failing = make_sector(zone, "failing", 14.0);
  failing.outcomes_allowed = 8'h02;
  send(failing);
  wait_gates(1, 10_000);
  fw.program_and_commit(clean);
  for (int i = 0; i < 2; i++) send(make_sector(clean, $sformatf("behind_%0d", i)));
  expect_held(failing, "hold_release");
  repeat (4000) @(negedge clk);
  check(done.size() == 0, "nothing leaves while the head sector is held");
  command_expect(OP_RELEASE, 0, "RELEASE of the held sector");
  drain(60_000);
endtask

// RETRY with the retry set while five followers fill the stores and a size change is armed
task automatic test_hold_retry();
  tbb_zone   zone = zone_512(14.0);
  tbb_zone   clean = zone_512();
  tbb_zone   retry = zone_512(14.0);
  tbb_zone   long_zone = zone_4k();
  tbb_sector failing;
  load_codes();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  fw.program_and_commit(zone);
  failing = make_sector(zone, "retried", 14.0);
  send(failing);
  wait_gates(1, 10_000);
  fw.program_and_commit(clean);
  for (int i = 0; i < 5; i++) send(make_sector(clean, $sformatf("follower_%0d", i)));
  expect_held(failing, "hold_retry");
  wait_gates(6, 20_000);
  repeat (6000) @(negedge clk);

  // Arm a 4 KiB zone and retry with other tuning
  retry.gbud = 2;
  retry.lbud = 9;
  retry.pmem = 48;
  retry.sdec = 6;
  foreach (retry.ddnp_weight[c]) retry.ddnp_weight[c] = 11;
  fw.program_retry(retry);
  fw.program_and_commit(long_zone);
  failing.tune = retry;
  failing.retried = 1;
  command_expect(OP_RETRY, 0, "RETRY of the held sector");
  expect_held(failing, "hold_retry after the retry");
  command_expect(OP_RELEASE, 0, "RELEASE after the retry");
  drain(80_000);
  check_eq("retried sector left as not converged", failing.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W],
           OUT_NOCONV);
endtask

// With hold on, the pressure cut takes the oldest sector that is not held
task automatic test_hold_cut();
  real sigma = 12.0;
  tbb_zone zone = zone_512(14.0);
  tbb_zone hard = zone_512(sigma);
  tbb_sector failing;
  int most;
  int cuts_in_decode;
  int cuts_in_pass;
  hard.gbud = 7;
  hard.lbud = 15;
  load_codes();
  apb.write(REG_CTRL, 32'h1 << CTRL_HOLD_EN);
  fw.program_and_commit(zone);
  failing = make_sector(zone, "held", 14.0);
  send(failing);
  wait_gates(1, 10_000);
  expect_held(failing, "hold_cut");
  fw.program_and_commit(hard);
  for (int i = 0; i < 5; i++) send(make_sector(hard, $sformatf("hard_%0d", i), sigma));
  wait_gates(6, 20_000);
  repeat (12000) @(negedge clk);
  apb.write(REG_CTRL, 32'h0);
  command_expect(OP_RELEASE, 0, "RELEASE of the held sector");

  // Release followers that failed while the hold was still enabled
  for (
      int round = 0; round < 40 && (plan.size() > 0 || framer_busy || gated.size() > 0); round++
  ) begin
    logic [31:0] status;
    repeat (2000) @(negedge clk);
    apb.read(REG_STATUS, status);
    if (status[STATUS_HELD] === 1'b1 && by_seq[status[STATUS_SEQ_LSB+:8]] != null) begin
      held_ids.push_back(by_seq[status[STATUS_SEQ_LSB+:8]].id);
      command_expect(OP_RELEASE, 0, "RELEASE of a follower held before the hold was disabled");
    end
  end
  drain(200_000);
  check(failing.status_seen[`WP_TU_CUT_BIT] === 1'b0, "held sector never cut");
  report_iterations("hold_cut", most);
  check_cuts("hold_cut", cuts_in_decode, cuts_in_pass);
  check(cut_cycles.size() > 0, "a cut acted while a sector was held");
endtask

// Flush at beat 200 of a 4 KiB packet with TREADY low
task automatic test_flush_200();
  tbb_zone zone = zone_4k(6.0);
  tbb_sector first;
  tbb_sector second;
  tbb_sector later;
  logic [31:0] status;
  int waited = 0;
  load_codes();
  fw.program_and_commit(zone);
  first = make_sector(zone, "flushed_0", 6.0);
  second = make_sector(zone, "flushed_1", 6.0);
  first.outcomes_allowed = 8'h20;
  second.outcomes_allowed = 8'h20;
  sink.stop_after_beats = 200;
  send(first);
  send(second);
  while (!sink.stopped && waited < 60_000) begin
    @(negedge clk);
    waited++;
  end
  check(sink.stopped == 1, "first packet reached beat 200");
  repeat (16) @(negedge clk);
  check(gated.size() == 2, $sformatf("two sectors in flight at the flush (%0d)", gated.size()));
  apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);
  repeat (16) @(negedge clk);
  sink.stop_after_beats = -1;
  apb.read(REG_IRQ_STATUS, status);
  check(status[IRQ_FLUSH] === 1'b1, "FLUSH interrupt raised");
  while (framer_busy || plan.size() > 0) @(negedge clk);
  later = make_sector(zone, "after_flush", 6.0);
  later.outcomes_allowed = 8'h03;
  send(later);
  drain(80_000);
endtask

// Block-coded sectors through a bank reloaded with another codebook
task automatic test_mtr_invalid();
  tbb_zone zone = zone_512(0.0);
  int book_a;
  int invalid = 0;
  tbb_sector sector;
  zone.nb = 20;
  zone.mb = 4;
  zone.bc_en = 1;
  zone.bc_m = 6;
  zone.bc_n = 8;
  zone.coded = ((4096 + 5) / 6) * 8;
  zone.bt_en = 1;
  zone.bt_len = 8;
  zone.pre_en = 1;
  load_code("tests/cases/code_mtr.code", 0);
  load_branch("tests/cases/mtr_branch.bt", 0);
  load_codebook("tests/cases/mtr_a.cb", 0);
  book_a = bank_book[0];
  load_codebook("tests/cases/mtr_b.cb", 0);
  fw.program_and_commit(zone);
  send(make_sector(zone, "book_b_clean"));
  send(make_sector(zone, "book_a_clean", 0.0, 0, book_a));
  send(make_sector(zone, "book_a_noisy", 14.0, 0, book_a));
  send(make_sector(zone, "book_b_noisy", 9.0));
  drain(80_000);
  foreach (done[i]) if (done[i].seen && done[i].status_seen[`WP_TU_INVALID_BIT]) invalid++;
  check(invalid >= 2, $sformatf("sectors from the first codebook flagged invalid (%0d)", invalid));
  foreach (done[i])
    if (done[i].name == "book_a_noisy")
      check(
          done[i].status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_NOCONV &&
          done[i].status_seen[`WP_TU_INVALID_BIT] === 1'b1,
          "failed sector with invalid codewords flagged");
endtask

// Hard reset under traffic, an access right after it, then traffic again
task automatic test_reset_traffic();
  tbb_zone zone = zone_512(10.0);
  logic [31:0] status;
  load_codes();
  fw.program_and_commit(zone);
  for (int i = 0; i < 5; i++) send(make_sector(zone, $sformatf("before_%0d", i), 10.0));
  wait_gates(4, 20_000);
  repeat (700) @(negedge clk);
  $display("tb_backend:   reset with %0d sectors in flight", gated.size());
  hard_reset(RESET_CYCLES, 1);
  apb.read(REG_STATUS, status);
  check_eq("STATUS after reset (held and busy clear)", status[2:1], 0);
  fw.program_and_commit(zone);
  for (int i = 0; i < 3; i++) send(make_sector(zone, $sformatf("after_%0d", i), 10.0));
  drain(60_000);
  check(done.size() == 3 && done[0].seq == 0, "sequence numbers restart at zero after reset");
endtask

// Use case 1: back-to-back 4 KiB sectors, one in eight needing four global iterations
task automatic test_long_use_case_1();
  real sigma = 6.0;
  real hard_sigma = 8.6;
  tbb_zone zone = zone_4k(sigma);
  longint start;
  longint elapsed;
  int most;
  int cuts_in_decode;
  int cuts_in_pass;
  int words[9];
  load_codes();
  fw.program_and_commit(zone);
  zone.bind_words(words);
  start = bus.cycle;
  for (int i = 0; i < 16; i++) begin
    tbb_sector sector;
    if (i % 8 == 3) begin
      int globals = 0;
      for (int attempt = 0; attempt < 12 && globals != 4; attempt++) begin
        sector = make_sector(zone, $sformatf("hard_%0d", i), hard_sigma);
        globals = tbb_sector_difficulty(
            sector.id,
            bank_code[zone.ebank],
            -1,
            -1,
            words,
            1,
            int'(zone.scr_seed),
            zone.lbud,
            zone.gbud
        );
      end
      check_eq($sformatf("hard_%0d needs four global iterations in the model", i), globals, 4);
    end else sector = make_sector(zone, $sformatf("uc1_%0d", i), sigma);
    send(sector);
  end
  drain(16 * SECTOR_CYCLES_4K + 100_000);
  elapsed = bus.cycle - start;
  report_iterations("use case 1", most);
  check_cuts("use case 1", cuts_in_decode, cuts_in_pass);
  check(cut_cycles.size() == 0, $sformatf("no sector cut (%0d cut actions)", cut_cycles.size()));
  foreach (done[i]) begin
    if (done[i].name.substr(0, 3) == "hard" && done[i].seen) begin
      real finish = real'(done[i].last_cycle - done[i].gate_cycle) / real'(SECTOR_CYCLES_4K);
      real deadline = real'(done[i].gate_cycle + 3 * SECTOR_CYCLES_4K + (SECTOR_CYCLES_4K - zone.lead * 12 / 44) - done[i].gate_cycle) / real'(SECTOR_CYCLES_4K);
      $display("tb_backend:   %s: G %0d, last beat %0.2f T after its gate, earliest cut %0.2f T",
               done[i].name, done[i].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], finish, deadline);
    end
  end
  $display(
      "tb_backend:   detector utilization %0.1f%% (LLR words x 32 / 8 engines), decoder utilization %0.1f%% over %0d cycles",
      100.0 * real'(llr_words) * 32.0 / (8.0 * real'(elapsed)),
      100.0 * real'(decoder_busy_cycles) / real'(elapsed), elapsed);
endtask

// Run one test by name
task automatic dispatch(string name, output bit known);
  known = 1;
  case (name)
    "clean": test_clean();
    "noisy_512": test_noisy_512();
    "cut_pressure": test_cut_pressure();
    "overrun": test_overrun();
    "hold_release": test_hold_release();
    "hold_retry": test_hold_retry();
    "hold_cut": test_hold_cut();
    "flush_200": test_flush_200();
    "mtr_invalid": test_mtr_invalid();
    "reset_traffic": test_reset_traffic();
    "long_use_case_1": test_long_use_case_1();
    default: known = 0;
  endcase
endtask

// Expand the test selection
function automatic void select_tests(string selection, ref string list[$]);
  string ci_set[$] = '{
      "clean",
      "noisy_512",
      "cut_pressure",
      "overrun",
      "hold_release",
      "hold_retry",
      "hold_cut",
      "flush_200",
      "mtr_invalid",
      "reset_traffic"
  };
  string long_set[$] = '{"long_use_case_1"};
  string item;
  int start = 0;
  list.delete();
  for (int i = 0; i <= selection.len(); i++) begin
    if (i == selection.len() || selection[i] == ",") begin
      item  = selection.substr(start, i - 1);
      start = i + 1;
      if (item == "all") foreach (ci_set[k]) list.push_back(ci_set[k]);
      else if (item == "long") foreach (long_set[k]) list.push_back(long_set[k]);
      else if (item.len() > 0) list.push_back(item);
    end
  end
endfunction
