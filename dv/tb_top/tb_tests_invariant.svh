// Noiseless decoding on every zone of the zone table, and the iteration budgets

localparam string ZONE_DIR = "tests/cases/zones";

int noiseless_bank_last = -1;

// Use a bank that holds the code, or load it into the bank the previous zone did not name
task automatic noiseless_code(tb_zone zone, string path);
  int handle = wp_dpi_code_open(path);
  for (int bank = 0; bank < 2; bank++) begin
    if (bank_code[bank] == handle) begin
      zone.ebank = 1'(bank);
      noiseless_bank_last = bank;
      return;
    end
  end
  zone.ebank = noiseless_bank_last < 0 ? 1'b0 : 1'(1 - noiseless_bank_last);
  load_code_file(path, zone.ebank);
  noiseless_bank_last = zone.ebank;
endtask

// Read sectors of a zone file on its own noiseless channel. Bit 0 of modes reads with the
// file's scrambler setting, bit 1 with it switched.
task automatic noiseless_zone(tb_zone zone, string label, bit lorentz, int sectors, int modes);
  open_track(zone.rate_gbps, lorentz ? CH_LORENTZ : CH_TANH, lorentz ? 2.5 : 1.5, 1, 30.0, 0.0,
             0.0, 0.0, 0.0, 1, zone.adc_scale);
  for (int mode = 0; mode < 2; mode++) begin
    tb_zone bound = zone.copy();
    string state;
    if (!modes[mode]) continue;
    if (mode == 1) bound.scr_en = ~zone.scr_en;
    state = "off";
    if (bound.scr_en) state = "on";
    $display("tb_top:   %s, scrambler %s", label, state);
    fw.program_and_commit(bound);
    for (int i = 0; i < sectors; i++)
      send_sector(bound, $sformatf("%s_scr%0d_%0d", label, bound.scr_en, i), 1);
    drain(sectors * (bound.size4k ? 60000 : 14000) + 20000);
  end
endtask

// Every zone file of one sector size. The zones alternate between the two scrambler modes
// unless both are asked for, and complement swaps the alternation.
task automatic noiseless_zone_files(bit size4k, bit both, bit complement);
  string kinds[2] = '{"tanh", "lorentz"};
  string rates[3] = '{"0900", "1500", "2200"};
  noiseless_bank_last = -1;
  foreach (kinds[k]) begin
    foreach (rates[r]) begin
      tb_zone zone = new();
      string sizes[2] = '{"512", "4k"};
      string codes[2] = '{"tests/cases/code_512.code", "tests/cases/code_4k.code"};
      string name = $sformatf("%s_%s_%s", kinds[k], rates[r], sizes[size4k]);
      int modes = both ? 3 : ((k * 3 + r) % 2 == int'(complement) ? 1 : 2);
      if (!zone.load($sformatf("%s/%s.zone", ZONE_DIR, name))) return;
      check_eq($sformatf("%s sector size", name), zone.size4k, size4k);
      noiseless_code(zone, codes[size4k]);
      noiseless_zone(zone, name, k == 1, 1, modes);
    end
  end
endtask

task automatic test_noiseless_zones_512();
  noiseless_zone_files(0, 0, 0);
endtask

task automatic test_noiseless_zones_512_swap();
  noiseless_zone_files(0, 0, 1);
endtask

task automatic test_noiseless_zones_4k();
  noiseless_zone_files(1, 1, 0);
endtask

// MTR format on the noiseless tanh channel, with and without the scrambler
task automatic test_noiseless_mtr();
  tb_zone zone = mtr_zone(0, 4);
  mtr_start();
  mtr_load_tables();
  noiseless_bank_last = 0;
  noiseless_zone(zone, "mtr", 0, 2, 3);
endtask

// Rate-8/10 code with the branch table on. A 384-bit block is not a whole number of codewords, so
// every inner parity block splits a codeword and the table must resume at its own position.
task automatic test_noiseless_parity_split();
  tb_zone zone = mtr_zone(1, 4);
  zone.bc_m = 8;
  zone.bc_n = 10;
  zone.coded = ((4096 + 7) / 8) * 10;
  zone.bt_bank = 1;
  zone.bt_len = 10;
  zone.pre_en = 0;
  mtr_start();
  load_code_file("tests/cases/code_mtr.code", 0);
  load_branch_file("tests/cases/split_branch.bt", 1);
  load_codebook_file("tests/cases/split.cb", 1);
  check_eq("parity blocks that split a codeword", parity_splits(zone), 3);
  noiseless_bank_last = 0;
  noiseless_zone(zone, "parity_split", 0, 2, 3);
  mtr_checker_report("parity_split", 4, 0.95);
endtask

// Hopeless sectors under every pair of global and local budgets, one at a time so that none is
// cut. Each must leave not converged with G and L equal to the budgets.
task automatic test_iteration_budgets();
  tb_zone zone = default_zone(2.2);
  tb_sector sectors[$];
  open_track(2.2);
  setup_read(zone);
  for (int glob = 1; glob <= 4; glob++) begin
    for (int loc = 1; loc <= 5; loc++) begin
      tb_sector sector;
      zone.gbud = glob;
      zone.lbud = loc;
      fw.program_and_commit(zone);
      sector = make_sector(zone, $sformatf("budget_g%0d_l%0d", glob, loc));
      damage_sector(zone, 1200, 77 + 5 * glob + loc);
      sector.outcomes_allowed = 8'h02;
      place_sector(sector);
      sectors.push_back(sector);
      drain(40000);
    end
  end
  foreach (sectors[i]) begin
    int glob = i / 5 + 1;
    int loc = i % 5 + 1;
    check(sectors[i].seen, $sformatf("%s left", sectors[i].name));
    if (!sectors[i].seen) continue;
    check_eq($sformatf("%s G at budget", sectors[i].name),
             sectors[i].status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W], glob);
    check_eq($sformatf("%s L at budget", sectors[i].name),
             sectors[i].status_seen[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], loc);
    check_eq($sformatf("%s not cut", sectors[i].name), sectors[i].status_seen[`WP_TU_CUT_BIT], 0);
  end
endtask

// Check the good-sector syndrome monitor itself: every good packet of a test was paired
task automatic test_good_syndrome_count();
  int unsigned packets = tb_inv_pkg::good_packets_checked;
  int unsigned decodes = tb_inv_pkg::decodes_checked;
  tb_zone zone = default_zone(2.2);
  open_track(2.2);
  setup_read(zone);
  for (int i = 0; i < 3; i++) send_sector(zone, $sformatf("syndrome_%0d", i), 1);
  drain(60000);
  check_eq("good packets checked against the bench syndrome",
           tb_inv_pkg::good_packets_checked - packets, 3);
  check(tb_inv_pkg::decodes_checked - decodes >= 3, $sformatf(
        "decodes seen by the decoder monitor (%0d)", tb_inv_pkg::decodes_checked - decodes));
endtask

task automatic dispatch_invariant(string name, output bit known);
  known = 1;
  case (name)
    "noiseless_zones_512": test_noiseless_zones_512();
    "noiseless_zones_512_swap": test_noiseless_zones_512_swap();
    "noiseless_zones_4k": test_noiseless_zones_4k();
    "noiseless_mtr": test_noiseless_mtr();
    "noiseless_parity_split": test_noiseless_parity_split();
    "iteration_budgets": test_iteration_budgets();
    "good_syndrome_count": test_good_syndrome_count();
    default: known = 0;
  endcase
endtask

function automatic void invariant_selection(ref string ci_set[$], ref string more_set[$]);
  ci_set.push_back("noiseless_zones_512");
  ci_set.push_back("good_syndrome_count");
  more_set.push_back("noiseless_zones_512_swap");
  more_set.push_back("noiseless_zones_4k");
  more_set.push_back("noiseless_mtr");
  more_set.push_back("noiseless_parity_split");
  more_set.push_back("iteration_budgets");
endfunction
