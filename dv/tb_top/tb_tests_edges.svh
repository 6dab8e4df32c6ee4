// Zone binding, flush and reset edge tests

localparam string EDGE_EEPR4_ZONE = "tests/cases/zones/lorentz_2200_512.zone";
localparam string EDGE_SHORT_CODE = "tests/cases/code_512_nb14.code";
localparam int EDGE_PACKET_LIMIT = 8000;
localparam int EDGE_IRQ_WAIT = 200;
localparam int EDGE_WGATE_CYCLES = 20;
localparam int EDGE_STALL_AFTER_FLUSH = 60;

// Wait at a falling edge until the bench's cycle count reaches a value
task automatic edge_wait_cycle(longint cycle);
  while (bus.cycle < cycle) @(negedge clk);
endtask

task automatic edge_wait_packet(tb_sector sector, int max_cycles);
  int waited = 0;
  while (!sector.seen && waited < max_cycles) begin
    @(negedge clk);
    waited++;
  end
  check(sector.seen, $sformatf("%s left within %0d cycles", sector.name, max_cycles));
endtask

// Place a sector and wait for its read gate edge
task automatic edge_gate(tb_sector sector);
  int gates = formatter.gate_count;
  place_sector(sector);
  wait_gate_count(gates + 1, 20000);
endtask

// EEPR4 zone at 2.2 Gb/s on its own noiseless Lorentzian track
task automatic edge_eepr4_zone(output tb_zone zone);
  zone = new();
  void'(zone.load(EDGE_EEPR4_ZONE));
  open_track(zone.rate_gbps, CH_LORENTZ, 2.5, 1, 30.0, 0.0, 0.0, 0.0, 0.0, 1, zone.adc_scale);
endtask

// Write only the shadow registers in which the new zone differs from the old one
task automatic edge_shadow_change(tb_zone from, tb_zone to);
  logic [15:0] list[$];
  to.offsets(list);
  foreach (list[i]) begin
    if (to.word(list[i]) != from.word(list[i])) apb.write(list[i], to.word(list[i]));
  end
endtask

// A wgate edge soon after a read gate edge makes a newly armed zone active while the read
// sector is still entering the front end. The sector must keep the zone of its own gate.
task automatic test_read_zone_wgate_edge();
  tb_zone zone_a;
  tb_zone zone_b;
  int offsets[$];
  bit refused;
  edge_eepr4_zone(zone_a);
  load_code_file("tests/cases/code_512.code", zone_a.ebank);

  // Same format at 1.5 Gb/s on PR(12321)
  zone_b = zone_a.copy();
  zone_b.rate_gbps = 1.5;
  zone_b.step = int'(2.4 / 1.5 * 16384.0 + 0.5);
  zone_b.target = '{8, 16, 24, 16, 8};
  fw.program_zone(zone_a);

  // Sweep the wgate edge, between a sector with no wgate and one with a late wgate
  offsets.push_back(-1);
  for (int offset = 22; offset <= 56; offset += 2) offsets.push_back(offset);
  offsets.push_back(400);

  foreach (offsets[k]) begin
    tb_sector sector;
    int offset = offsets[k];
    tb_zone active = offset < 0 ? zone_a : zone_b;
    string what = offset < 0 ? "no wgate" :
        $sformatf("wgate %0d cycles after the read gate edge", offset);

    // Arm zone A for the read gate and leave zone B in the shadow set
    if (k > 0) edge_shadow_change(zone_b, zone_a);
    fw.commit(refused);
    check(!refused, "COMMIT of zone A accepted");
    edge_shadow_change(zone_a, zone_b);
    sector = make_sector(zone_a, offset < 0 ? "no_wgate" : $sformatf("wgate_at_%0d", offset));
    sector.exact = 1;
    edge_gate(sector);

    // Commit zone B after the edge, then raise wgate with no write sector in flight
    fw.commit(refused);
    check(!refused, "COMMIT of zone B accepted");
    $display("tb_top:   %s, %s", sector.name, what);
    if (offset >= 0) begin
      edge_wait_cycle(sector.gate_cycle + offset);
      bus.wgate <= 1'b1;
      repeat (EDGE_WGATE_CYCLES) @(negedge clk);
      bus.wgate <= 1'b0;
    end else repeat (EDGE_WGATE_CYCLES) @(negedge clk);

    // The write gate was an EARLY fault that drained nothing, and it made zone B active
    wr_expect_faults(offset < 0 ? 6'h0 : 6'h1 << WFAULT_EARLY, what);
    apb.expect_read(REG_Z_TIMING + ACTIVE_OFFSET, active.word(REG_Z_TIMING),
                    {what, ": active STEP"});
    apb.expect_read(REG_Z_TARGET + ACTIVE_OFFSET, active.word(REG_Z_TARGET),
                    {what, ": active target"});
  end
  drain(40000);
endtask

// The EEPR4 zone on the three-layer code, with one global and three local iterations
task automatic edge_flush_setup(output tb_zone zone);
  edge_eepr4_zone(zone);
  zone.nb = 14;
  zone.mb = 3;
  zone.ebank = 1;
  zone.gbud = 1;
  zone.lbud = 3;
  load_code_file(EDGE_SHORT_CODE, zone.ebank);
  fw.program_and_commit(zone);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_FAIL);
endtask

// Check DONE, FAIL and FLUSH after a sector's packet, and irq with FAIL alone enabled
task automatic edge_expect_irq(tb_sector sector, bit flushed, string what);
  logic [31:0] status;
  bit failed = sector.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] != OUT_GOOD;
  repeat (EDGE_IRQ_WAIT) @(negedge clk);
  apb.read(REG_IRQ_STATUS, status);
  check_eq({what, ": DONE"}, status[`WP_IRQ_DONE], 1'b1);
  check_eq({what, ": FAIL set exactly for a packet that is not good"}, status[`WP_IRQ_FAIL],
           failed);
  check_eq({what, ": FLUSH"}, status[`WP_IRQ_FLUSH], flushed);
  check_eq({what, ": irq follows FAIL"}, bus.irq, failed);
  apb.write(REG_IRQ_STATUS, 32'hFF);
endtask

// Read one clean sector and measure its first and last beats on m_axis from its read gate edge
task automatic edge_calibrate(tb_zone zone, output int first_beat, output int last_beat);
  tb_sector sector = make_sector(zone, "calibration");
  sector.exact = 1;
  edge_gate(sector);
  edge_wait_packet(sector, 20000);
  first_beat = int'(sector.first_cycle - sector.gate_cycle);
  last_beat  = int'(sector.last_cycle - sector.gate_cycle);
  $display("tb_top:   calibration: first beat %0d and last beat %0d cycles after the read gate edge, model front-end report at %0d",
           first_beat, last_beat, sector.done_cycle - sector.gate_cycle);
  edge_expect_irq(sector, 0, "clean sector");
endtask

// Check a flushed packet beat by beat and return the first beat with outcome flushed, or -1.
// Beats before it carry the written data with outcome good, and beats from it on are zero.
function automatic int edge_flushed_beats(tb_sector sector, string what);
  int first = -1;
  int bad_order = 0;
  int bad_data = 0;
  int bad_zero = 0;
  foreach (sector.user_seen[i]) begin
    logic [`WP_OUT_W-1:0] outcome = sector.user_seen[i][`WP_TU_OUT_LSB+:`WP_OUT_W];
    if (outcome == OUT_FLUSHED) begin
      if (first < 0) first = i;
      if (sector.data_seen[i] !== 64'h0) bad_zero++;
    end else begin
      if (first >= 0 || outcome != OUT_GOOD) bad_order++;
      if (i >= sector.data.size() || sector.data_seen[i] !== sector.data[i]) bad_data++;
    end
  end
  check(bad_order == 0, $sformatf("%s: good beats, then flushed beats (%0d out of order)", what,
                                  bad_order));
  check(bad_data == 0, $sformatf("%s: beats before the flush carry the written data (%0d differ)",
                                 what, bad_data));
  check(bad_zero == 0, $sformatf("%s: flushed beats are zero (%0d nonzero)", what, bad_zero));
  return first;
endfunction

// Flush a sector in the cycle a given number of cycles after its read gate edge. With a stall
// offset of zero or more, TREADY is low from that cycle after the edge until 60 cycles after
// the flush.
task automatic edge_flush_sector(tb_zone zone, string name, int offset, int stall_from,
                                 output tb_sector sector, output int first_flushed,
                                 output bit waiting);
  int assertions = tb_assert_failures();
  first_flushed = -1;
  sector = make_sector(zone, name);
  sector.outcomes_allowed = (8'h1 << OUT_GOOD) | (8'h1 << OUT_FLUSHED);
  edge_gate(sector);
  if (stall_from >= 0) begin
    sink.stall_from  = sector.gate_cycle + stall_from;
    sink.stall_until = 64'h7FFF_FFFF_FFFF;
  end

  // The CTRL write takes effect at the end of its setup phase, and the flush cycle follows it
  edge_wait_cycle(sector.gate_cycle + offset - 2);
  waiting = bus.m_axis_tvalid === 1'b1;
  apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);
  if (stall_from >= 0) sink.stall_until = sector.gate_cycle + offset + EDGE_STALL_AFTER_FLUSH;
  edge_wait_packet(sector, EDGE_PACKET_LIMIT);
  sink.stall_from = -1;
  if (!sector.seen) return;

  first_flushed = edge_flushed_beats(sector, name);
  $display("tb_top:   %s: flush %0d cycles after the read gate edge, %0d after the model's front-end report, first flushed beat %0d",
           name, offset, sector.gate_cycle + offset - sector.done_cycle, first_flushed);
  edge_expect_irq(sector, 1, name);
  check(tb_assert_failures() == assertions, $sformatf(
        "%s: no bound assertion failed around the flush (%0d failed)", name,
        tb_assert_failures() - assertions));
endtask

// A flush while the packet is in the release must still raise FAIL
task automatic test_flush_release_fail();
  tb_zone zone;
  tb_sector sector;
  int first_beat;
  int last_beat;
  int first_flushed;
  int in_release = 0;
  bit waiting;
  edge_flush_setup(zone);
  edge_calibrate(zone, first_beat, last_beat);

  // Sweep the flush across the packet with TREADY high
  for (int offset = first_beat - 8; offset <= last_beat + 4; offset += 6) begin
    edge_flush_sector(zone, $sformatf("release_flush_%0d", offset), offset, -1, sector,
                      first_flushed, waiting);
    if (first_flushed > 0) in_release++;
  end
  check(in_release >= 4, $sformatf("%0d flushes fell after the first beat and before TLAST",
                                   in_release));

  // Flush while the first beat waits with TREADY low
  for (int k = 0; k < 5; k++) begin
    int offset = first_beat + 15 + 50 * k;
    string name = $sformatf("stalled_flush_%0d", offset);
    edge_flush_sector(zone, name, offset, first_beat - 40, sector, first_flushed, waiting);
    check(waiting, {name, ": first beat waiting on m_axis at the flush"});
    check_eq({name, ": first flushed beat"}, first_flushed, 1);
  end

  // Show that later sectors are unharmed
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("after_flush_%0d", i), 1);
  drain(40000);
endtask

// A flush at any point of the decode, its load and final pass included, fires no assertion
task automatic test_flush_decode_phases();
  tb_zone zone;
  tb_sector sector;
  int first_beat;
  int last_beat;
  int first_flushed;
  bit waiting;
  edge_flush_setup(zone);
  edge_calibrate(zone, first_beat, last_beat);

  // Sweep the flush over the last 200 cycles before the release
  for (int offset = first_beat - 200; offset <= first_beat - 8; offset += 4) begin
    string name = $sformatf("decode_flush_%0d", offset);
    edge_flush_sector(zone, name, offset, -1, sector, first_flushed, waiting);
    check_eq({name, ": every beat flushed"}, first_flushed, 0);
  end

  // Show that later sectors are unharmed
  for (int i = 0; i < 2; i++) send_sector(zone, $sformatf("after_flush_%0d", i), 1);
  drain(40000);
endtask

// Restart the front-end model and the scoreboard as the device resets, keeping the track. A
// read gate still high after the reset is a new sector with the settings of reset.
function automatic void edge_restart_models();
  tb_sector tail;
  formatter.gated.delete();
  formatter.gate_count = 0;
  formatter.records_seen = 0;
  formatter.configure = 0;
  tb_fe_reset();
  scoreboard.reset();
  if (formatter.current == null) return;
  tail = new({formatter.current.name, "_after_reset"}, blank_zone());
  tail.rise_cycle = formatter.current.rise_cycle;
  tail.fall_cycle = formatter.current.fall_cycle;
  tail.outcomes_allowed = 8'h1 << OUT_NOSYNC;
  formatter.current = tail;
endfunction

// Hold rst_n low for exactly one cycle, starting at this falling edge
task automatic edge_reset_pulse(string what);
  $display("tb_top:   one-cycle reset %s", what);
  bus.rst_n <= 1'b0;
  edge_restart_models();
  @(negedge clk);
  reset_cycle = bus.cycle + 1;
  bus.rst_n <= 1'b1;
  check_eq({what, ": m_axis_tvalid low after the reset"}, bus.m_axis_tvalid, 1'b0);
endtask

// Read ID, or write IRQ_ENABLE and read it back, starting in the first cycle after reset
task automatic edge_first_access(bit write, string what);
  logic [31:0] data;
  bit error;
  bit done;
  if (write) begin
    apb.access(1'b1, REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_WFAULT, data, error, done, 1);
    check(done && !error, {what, ": IRQ_ENABLE write in the first cycle after reset"});
    apb.expect_read(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_WFAULT, {what, ": IRQ_ENABLE"});
  end else begin
    apb.access(1'b0, REG_ID, 32'h0, data, error, done, 1);
    check(done && !error, {what, ": ID read in the first cycle after reset"});
    check_eq({what, ": ID read in the first cycle after reset"}, data, 32'h5750_0100);
  end
endtask

// One-cycle reset while a write sector is being pulled
task automatic edge_reset_write(wr_zone wz);
  wr_sector lost;
  wr_sector after;
  bit seen;
  int valid_after = 0;
  lost = wr_make(wz, "write_at_reset");
  wr_send(lost);
  wr_wait_valid(6000, seen);
  check(seen, "write sector prefilled before its gate");
  fork
    wr_gate(lost, wz.zone.rate_gbps, 600);
    begin
      while (lost.gate_rise_cycle < 0) @(negedge clk);
      edge_wait_cycle(lost.gate_rise_cycle + 300);
      edge_reset_pulse("with the write gate high and the PHY pulling");

      // The gate that spans the reset is an EARLY fault, so nothing more is offered in it
      fork
        edge_first_access(1, "write gate across reset");
        while (bus.wgate === 1'b1) begin
          #1;
          if (bus.wphy_valid !== 1'b0) valid_after++;
          @(negedge clk);
        end
      join
    end
  join
  check(valid_after == 0, $sformatf("wphy_valid low after the reset in the same gate (%0d cycles)",
                                    valid_after));
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  wr_expect_faults(6'h1 << WFAULT_EARLY, "gate high across a one-cycle reset");
  wr_expect_wdone(0, "no sector written across the reset");

  // Commit again and write a whole sector
  wr_program(wz);
  after = wr_make(wz, "write_after_reset");
  wr_send(after, 10);
  wr_write(after, wz.zone.rate_gbps);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(6'h0, "sector after the reset");
  wr_expect_wdone(1, "one sector since the reset");
  void'(wr_place_readback(after));
  drain(40000);
endtask

// One-cycle reset a number of cycles after a read gate edge, or after its fall, then a clean
// sector
task automatic edge_reset_read(tb_zone zone, int offset, bit after_fall);
  tb_sector sector = make_sector(zone, $sformatf("read_reset_%0d_%0d", after_fall, offset));
  longint length;
  string what;
  edge_gate(sector);
  length = sector.fall_cycle - sector.rise_cycle;
  if (after_fall) begin
    what = $sformatf("%0d cycles after the read gate fell", offset);
    edge_wait_cycle(sector.gate_cycle + length + offset);
  end else begin
    what = $sformatf("%0d cycles after the read gate edge, with the gate high", offset);
    edge_wait_cycle(sector.gate_cycle + offset);
  end
  edge_reset_pulse(what);
  edge_first_access(1'(offset % 2), what);
  fw.program_and_commit(zone);
  send_sector(zone, $sformatf("after_reset_%0d_%0d", after_fall, offset), 1);
  drain(40000);
endtask

// One-cycle reset while a packet is on m_axis
task automatic edge_reset_release(tb_zone zone);
  tb_sector sector = make_sector(zone, "release_reset");
  int beats;
  edge_gate(sector);
  beats = sink.beat_count;
  while (sink.beat_count < beats + 20 && bus.cycle < sector.gate_cycle + 20000) @(negedge clk);
  check(sink.beat_count >= beats + 20, "packet on m_axis before the reset");
  edge_reset_pulse("with a packet on m_axis");
  edge_first_access(0, "packet on m_axis");
  fw.program_and_commit(zone);
  send_sector(zone, "after_release_reset", 1);
  drain(40000);
endtask

// Resets of a single cycle in mid-traffic fire no assertion and harm no later sector
task automatic test_reset_one_cycle();
  wr_zone wz = wr_zone_512(2.2);
  tb_zone zone = wz.zone;
  wr_setup(wz);
  edge_reset_write(wz);

  // Read gate high across the reset, then low
  fw.program_and_commit(zone);
  edge_reset_read(zone, 400, 0);
  edge_reset_read(zone, 41, 0);
  edge_reset_read(zone, 40, 1);
  edge_reset_read(zone, 501, 1);
  edge_reset_release(zone);
endtask

task automatic dispatch_edges(string name, output bit known);
  known = 1;
  case (name)
    "read_zone_wgate_edge": test_read_zone_wgate_edge();
    "flush_release_fail": test_flush_release_fail();
    "flush_decode_phases": test_flush_decode_phases();
    "reset_one_cycle": test_reset_one_cycle();
    default: known = 0;
  endcase
endtask

function automatic void edges_selection(ref string ci_set[$], ref string more_set[$]);
  ci_set.push_back("read_zone_wgate_edge");
  ci_set.push_back("flush_release_fail");
  ci_set.push_back("reset_one_cycle");
  more_set.push_back("flush_decode_phases");
endfunction
