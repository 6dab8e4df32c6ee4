// Sector format tests

// Return a 512-byte zone at 2.2 Gb/s with the given scrambler fields
function automatic tb_zone scrambler_zone(bit enable, logic [15:0] seed);
  tb_zone zone = default_zone(2.2);
  zone.scr_en   = enable;
  zone.scr_seed = seed;
  return zone;
endfunction

// Clean sectors written with the scrambler bypassed
task automatic test_format_scrambler_off();
  tb_zone zone = scrambler_zone(0, 16'h2468);
  open_track(2.2);
  setup_read(zone);
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("unscrambled_%0d", i), 1);
  drain(2 * 12000 + 20000);
endtask

// Noisy sectors with the scrambler bypassed, replayed bit for bit by the model
task automatic test_format_scrambler_off_noisy();
  tb_zone zone = scrambler_zone(0, 16'h2468);
  open_track(2.2, CH_TANH, 1.5, 0, 21.0, 0.10, 0.15);
  setup_read(zone);
  sink.ready_percent = 80;
  for (int i = 0; i < 4; i++) send_sector(zone, $sformatf("unscrambled_noisy_%0d", i));
  drain(120000);
  void'(report_iterations("format_scrambler_off_noisy"));
endtask

// Scrambler settings change between sectors through the shadow set
task automatic test_format_scrambler_switch();
  tb_zone zones[4];
  zones[0] = scrambler_zone(0, 16'h2468);
  zones[1] = scrambler_zone(1, 16'h0000);
  zones[2] = scrambler_zone(1, 16'hFFFF);
  zones[3] = scrambler_zone(0, 16'h0000);
  open_track(2.2);
  setup_read(zones[0]);
  foreach (zones[i]) begin
    // Commit the next setting once the previous sector's gate has risen
    if (i > 0) fw.program_and_commit(zones[i]);
    $display("tb_top:   sector %0d with SCR_EN %0d and SCR_SEED %04h", i, zones[i].scr_en,
             zones[i].scr_seed);
    send_sector(zones[i], $sformatf("scrambler_%0d", i), 1);
    wait_gate_count(i + 1, 40000);
  end
  drain(60000);
endtask

// Run one format test by name
task automatic dispatch_format(string name, output bit known);
  known = 1;
  case (name)
    "format_scrambler_off": test_format_scrambler_off();
    "format_scrambler_off_noisy": test_format_scrambler_off_noisy();
    "format_scrambler_switch": test_format_scrambler_switch();
    default: known = 0;
  endcase
endtask

// Format tests of the CI and default selections
function automatic void format_selection(ref string ci_set[$], ref string all_set[$]);
  ci_set.push_back("format_scrambler_off");
  all_set.push_back("format_scrambler_off_noisy");
  all_set.push_back("format_scrambler_switch");
endfunction
