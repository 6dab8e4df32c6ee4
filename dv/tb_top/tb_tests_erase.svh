// Erased codeword tests

// Thermal asperity of the erased sectors: its height in ADC steps, its rise time constant in
// bits and the codeword bit where it starts. It decays by a factor of five over the codeword and
// postamble, so every cycle hits the threshold until after the end of the codeword.
localparam real ERASED_TA_STEPS = 200.0;
localparam real ERASED_TA_RISE_BITS = 20.0;
localparam int ERASED_TA_START_BIT = 8;
localparam int ERASED_TA_THR = 45;
localparam int ERASED_PINNED_BITS = 16;
localparam int ERASED_SEEDS = 4;

// The channel keeps the asperity for this many decay time constants before the next sector, so
// that it has fallen below a fifth of an ADC step when the next gate rises
localparam int ERASED_HOLD_SPANS = 7;

import "DPI-C" function int tb_sector_zero_first(int bits);
import "DPI-C" function int tb_record_erasure(
  int id,
  output int first,
  output int last
);
import "DPI-C" function int tb_seen_codeword(
  int kept_id,
  output int differ,
  output int ones
);

// TA_EXT of each seed, spread over 8 to 37
function automatic int erased_ta_ext(int seed_index);
  return 8 + (29 * seed_index) / (ERASED_SEEDS - 1);
endfunction

// Zone of the erased codeword: the misframe zone on the EEPR4 or the PR(12321) zone file of a
// rate, with the asperity threshold
function automatic tb_zone erased_zone(bit eepr4, string rate_name = "2200");
  tb_zone zone = misframe_zone(
      {"tests/cases/zones/", eepr4 ? "lorentz_" : "tanh_", rate_name, "_512.zone"}
  );
  if (zone == null) return null;
  zone.ta_thr = ERASED_TA_THR;
  return zone;
endfunction

// Open the zone file's noiseless channel, load the code and commit the zone
task automatic erased_setup(tb_zone zone, bit eepr4, int seed,
                            string code_path = "tests/cases/code_512_nb14.code");
  if (eepr4)
    open_track(zone.rate_gbps, CH_LORENTZ, 2.5, 1, 30.0, 0.0, 0.0, 0.0, 0.37, seed, zone.adc_scale);
  else open_track(zone.rate_gbps, CH_TANH, 1.5, 1, 30.0, 0.0, 0.0, 0.0, 0.61, seed, zone.adc_scale);
  load_code_file(code_path, zone.ebank);
  fw.program_and_commit(zone);
endtask

// Build a sector whose first coded bits are 0, keep a copy, place it with the asperity over its
// codeword and add white noise over it. The asperity stays on the track until it has decayed.
// Without a decay time it decays by a factor of five over the codeword and postamble.
function automatic tb_sector erased_write(
    tb_zone zone, string name, int seed, ref int kept[$], input int pinned = ERASED_PINNED_BITS,
    real rise_bits = ERASED_TA_RISE_BITS, real decay_bits = 0.0);
  tb_sector sector = make_sector(zone, name);
  longint cursor_bits = longint'($ceil(real'(formatter.track_cycle + 64) * 4.0 / track_ratio));
  int gap_bits = int'($ceil(real'(GAP_CYCLES) * 4.0 / track_ratio));
  longint first_bit;
  longint last_bit;
  longint start_bit;
  longint hold_bits;
  if (decay_bits <= 0.0) decay_bits = real'(zone.nb * `WP_Z + POSTAMBLE_BITS) / $ln(5.0);
  if (pinned > 0 && tb_sector_zero_first(pinned) != 0)
    fail($sformatf("%s: the bench could not pin the first %0d coded bits", name, pinned));
  foreach (sector.data[i]) sector.data[i] = tb_user_beat(i);
  kept.push_back(tb_sector_keep());

  // Start the asperity at its codeword bit
  if (tb_track_bits() < cursor_bits) tb_track_skip(cursor_bits - tb_track_bits(), 1, sector_seed);
  first_bit = tb_track_bits() + gap_bits;
  start_bit = first_bit + zone.pre_len + (zone.bak_off > 16 ? zone.bak_off : 16) + 16 +
      ERASED_TA_START_BIT;
  void'(tb_track_set(CHP_TA_START, real'(start_bit)));
  void'(tb_track_set(CHP_TA_AMP, ERASED_TA_STEPS / zone.adc_scale));
  void'(tb_track_set(CHP_TA_RISE, rise_bits));
  void'(tb_track_set(CHP_TA_DECAY, decay_bits));

  // Place the sector and play idle bits until the asperity has decayed
  sector.rise_cycle = (tb_track_add(gap_bits, sector_seed) + 3) / 4;
  last_bit = tb_track_bits();
  sector.fall_cycle = (tb_track_bit_sample(last_bit) + 3) / 4;
  hold_bits = start_bit + longint'($ceil(ERASED_HOLD_SPANS * decay_bits)) - last_bit;
  tb_track_skip(hold_bits, 1, sector_seed + 1);
  void'(tb_track_set(CHP_TA_AMP, 0.0));
  void'(tb_track_set(CHP_TA_START, -1.0));
  formatter.add(sector);

  tb_track_noise(tb_track_bit_sample(first_bit), tb_track_bit_sample(last_bit), MISFRAME_NOISE,
                 seed);
  sector.outcomes_allowed = 8'h1 << OUT_NOCONV;
  return sector;
endfunction

// Outcome, counts and flags of a packet
function automatic string erased_status(logic [`WP_TUSER_W-1:0] user);
  string text = $sformatf(
      "%s, G %0d L %0d unsat %0d",
      outcome_name(
          int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W])
      ),
      user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
      user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W],
      user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W]
  );
  if (user[`WP_TU_TA_BIT]) text = {text, ", TA"};
  if (user[`WP_TU_CUT_BIT]) text = {text, ", CUT"};
  return text;
endfunction

// Check and print an erased sector: what the asperity erased, how it left and how its data
// relate to the written data. The erasure must end at the codeword end, or with last_max given
// at or before that bit.
function automatic void erased_check(tb_sector sector, int kept_id, int ta_ext, ref int good,
                                     ref int wrong, input int pinned = ERASED_PINNED_BITS,
                                     int last_max = -1);
  logic [`WP_TUSER_W-1:0] user = sector.status_seen;
  int codeword_bits = sector.zone.nb * `WP_Z;
  int outcome;
  int erased;
  int first;
  int last;
  int differ = -1;
  int ones = -1;
  string decided = "all-zero codeword";
  string window = "pinned";
  if (pinned == 0) window = "first";
  if (!sector.seen) begin
    fail($sformatf("%s: no packet", sector.name));
    return;
  end
  outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
  erased  = tb_record_erasure(sector.record, first, last);
  foreach (sector.data_seen[b]) tb_seen_beat(b, longint'(sector.data_seen[b]));
  if (tb_seen_codeword(kept_id, differ, ones) != 0)
    fail($sformatf("%s: the written codeword was not kept", sector.name));
  if (ones != 0) decided = $sformatf("%0d systematic bits set", ones);
  $display("tb_top:   %s: TA_EXT %0d, %0d of %0d codeword bits erased (bits %0d to %0d); %s",
           sector.name, ta_ext, erased, codeword_bits, first, last, erased_status(user));
  $display("tb_top:     returned data: %0d of %0d codeword bits differ from those written, %s",
           differ, codeword_bits, decided);

  // Check that the asperity erased the codeword from inside the first bits to its end or limit
  check(first >= 0 && first < ERASED_PINNED_BITS, $sformatf(
        "%s first erased bit among the %0d %s bits (bit %0d)",
        sector.name,
        ERASED_PINNED_BITS,
        window,
        first
        ));
  if (last_max < 0)
    check_eq($sformatf("%s last erased bit at the codeword end", sector.name), last,
             codeword_bits - 1);
  else
    check(last >= 0 && last <= last_max, $sformatf(
          "%s last erased bit at most bit %0d (bit %0d)", sector.name, last_max, last));
  check_eq($sformatf("%s erased bits without a gap", sector.name), erased, last - first + 1);

  // Check that the sector was flagged failed and never good with other data
  if (outcome == OUT_GOOD) good++;
  if (outcome == OUT_GOOD && differ != 0) wrong++;
  check(outcome != OUT_GOOD || differ == 0, $sformatf(
        "%s reported good carries the written data (%0d codeword bits differ)", sector.name, differ
        ));
  check_eq($sformatf("%s outcome not converged", sector.name), outcome, OUT_NOCONV);
  check(user[`WP_TU_TA_BIT], $sformatf("%s TA set", sector.name));
  check(!user[`WP_TU_CUT_BIT], $sformatf("%s not cut", sector.name));
  check_eq($sformatf("%s G at the budget", sector.name), user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
           sector.zone.gbud);
  check(user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W] != 0, $sformatf(
        "%s unsatisfied checks nonzero", sector.name));
endfunction

// Check and print a sector that follows an erased one
function automatic void erased_check_after(tb_sector sector);
  logic [`WP_TUSER_W-1:0] user = sector.status_seen;
  int erased;
  int first;
  int last;
  if (!sector.seen) begin
    fail($sformatf("%s: no packet", sector.name));
    return;
  end
  erased = tb_record_erasure(sector.record, first, last);
  $display("tb_top:   %s: %0d codeword bits erased; %s", sector.name, erased, erased_status(user));
  check_eq($sformatf("%s erased bits after the asperity decayed", sector.name), erased, 0);
  check(!user[`WP_TU_TA_BIT], $sformatf("%s TA clear", sector.name));
endfunction

// Send a settling sector, then four erased sectors with TA_EXT from 8 to 37, each followed by a
// normal sector, on one target, and check them
task automatic erased_run(bit eepr4, int seed);
  tb_zone base = erased_zone(eepr4);
  string target = eepr4 ? "eepr4" : "pr12321";
  string label = eepr4 ? "EEPR4" : "PR(12321)";
  tb_sector erased[$];
  tb_sector after[$];
  tb_sector settle;
  int kept[$];
  int erased_kept[$];
  int good = 0;
  int wrong = 0;
  if (base == null) return;
  $display("tb_top:   erased codewords on %s", label);
  erased_setup(base, eepr4, seed);
  settle = misframe_write(base, {"erased_settle_", target}, DEFECT_NONE, 0, 0, seed + 1, kept);
  settle.exact = 1;

  // Commit each seed's TA_EXT once the gate before it has risen
  for (int i = 0; i < ERASED_SEEDS; i++) begin
    tb_zone   zone = base.copy();
    tb_sector sector;
    wait_gate_count(1 + 2 * i, 40000);
    zone.ta_ext = erased_ta_ext(i);
    fw.program_and_commit(zone);
    erased.push_back(erased_write(
                     zone, $sformatf("erased_%s_%0d", target, i), seed + 10 + 2 * i, kept));
    erased_kept.push_back(kept[$]);
    sector = misframe_write(
        zone,
        $sformatf(
            "after_erased_%s_%0d", target, i
        ),
        DEFECT_NONE,
        0,
        0,
        seed + 11 + 2 * i,
        kept
    );
    sector.exact = 1;
    after.push_back(sector);
  end
  drain((1 + 2 * ERASED_SEEDS) * 12000 + 40000);

  // Report and check every erased sector and its follower
  foreach (erased[i]) begin
    erased_check(erased[i], erased_kept[i], erased_ta_ext(i), good, wrong);
    erased_check_after(after[i]);
  end
  $display("tb_top:   erased codewords on %s: %0d of %0d good, %0d of them with other data", label,
           good, erased.size(), wrong);
endtask

// A thermal asperity from codeword bit 8 to beyond the codeword's end erases all but a few of the
// first codeword bits, which are written 0. Every erased sector must leave not converged with TA
// set, and the sector after it must return its data.
task automatic test_asperity_erased_codeword();
  erased_run(1, 5200);
  hard_reset();
  erased_run(0, 5300);
endtask

// Asperity of the uncovered-column sectors: a rise of a few bits to its full height, and a decay
// time constant of 60 codeword samples, which are bits on the track
localparam real UNCOVERED_TA_RISE_BITS = 2.0;
localparam real UNCOVERED_TA_DECAY_BITS = 60.0;
localparam int UNCOVERED_TA_EXT = 200;
localparam int UNCOVERED_SECTORS = 3;
localparam int UNCOVERED_GBUD = 3;

// Zone of the uncovered-column sectors at 2.2 Gb/s from its zone file, or at 1.2 Gb/s from the
// 1.5 Gb/s zone file with STEP and LEAD for the lower rate
function automatic tb_zone uncovered_zone(real rate_gbps, bit eepr4, int seed);
  tb_zone zone = erased_zone(eepr4, rate_gbps > 2.0 ? "2200" : "1500");
  int unsigned state = 32'(seed) * 32'd1103515245 + 32'd12345;
  if (zone == null) return null;
  if (zone.rate_gbps != rate_gbps) begin
    zone.lead = int'($ceil(real'(zone.lead) * rate_gbps / zone.rate_gbps));
    zone.rate_gbps = rate_gbps;
    zone.step = int'(2.4 / rate_gbps * 16384.0 + 0.5);
  end
  zone.ta_ext = UNCOVERED_TA_EXT;
  zone.pmem = 32;
  zone.sdet = 8;
  zone.sdec = 8;
  zone.gbud = UNCOVERED_GBUD;
  zone.lbud = 5;
  zone.eq_mu = 3;
  zone.eq_freeze = 1;
  zone.bt_en = 0;
  zone.scr_seed = state[31:16];
  return zone;
endfunction

// Send three sectors with an asperity over column 0 of the uncovered code and a normal sector
// after them, on one rate and target, and check them
task automatic uncovered_run(real rate_gbps, bit eepr4, int seed);
  tb_zone zone = uncovered_zone(rate_gbps, eepr4, seed);
  string label = "PR(12321)";
  string tag = "pr12321";
  tb_sector erased[$];
  tb_sector after;
  int kept[$];
  int erased_kept[$];
  int good = 0;
  int wrong = 0;
  if (zone == null) return;
  if (eepr4) begin
    label = "EEPR4";
    tag   = "eepr4";
  end
  label = $sformatf("%s at %0.1f Gb/s", label, rate_gbps);
  tag   = $sformatf("%s_%0d", tag, int'(rate_gbps * 10.0));
  $display("tb_top:   uncovered column 0 on %s, scrambler seed %04h", label, zone.scr_seed);
  erased_setup(zone, eepr4, seed, "tests/cases/code_512_nb14_uncovered.code");

  // Write the erased sectors and the normal one
  for (int i = 0; i < UNCOVERED_SECTORS; i++) begin
    erased.push_back(erased_write(
                     zone,
                     $sformatf(
                         "uncovered_%s_%0d", tag, i
                     ),
                     seed + 10 + i,
                     kept,
                     0,
                     UNCOVERED_TA_RISE_BITS,
                     UNCOVERED_TA_DECAY_BITS
                     ));
    erased_kept.push_back(kept[$]);
  end
  after = misframe_write(zone, $sformatf("after_uncovered_%s", tag), DEFECT_NONE, 0, 0, seed + 20,
                         kept);
  after.exact = 1;
  drain((UNCOVERED_SECTORS + 1) * 12000 + 40000);

  // Report and check every erased sector and the one after them
  foreach (erased[i])
    erased_check(erased[i], erased_kept[i], zone.ta_ext, good, wrong, 0, `WP_Z - 1);
  erased_check_after(after);
  $display("tb_top:   uncovered column 0 on %s: %0d of %0d erased sectors good, %s", label, good,
           erased.size(), $sformatf("%0d of them with other data", wrong));
endtask

// The edge list leaves column 0 in no check row, and an asperity from codeword bit 8 erases
// about 300 bits inside that column. Every erased sector must leave not converged with TA set,
// and the normal sector after them must return its data.
task automatic test_asperity_uncovered_column();
  uncovered_run(2.2, 1, 5400);
  hard_reset();
  uncovered_run(2.2, 0, 5500);
  hard_reset();
  uncovered_run(1.2, 1, 5600);
  hard_reset();
  uncovered_run(1.2, 0, 5700);
endtask
