// Write-path tests

// Write-path registers
localparam logic [15:0] REG_WSTATUS = 16'h018;
localparam logic [15:0] REG_WFAULT = 16'h01C;
localparam logic [15:0] REG_Z_PCOMP0 = 16'h158;
localparam logic [15:0] REG_Z_PCOMP1 = 16'h15C;
localparam int WFAULT_EARLY = 0;
localparam int WFAULT_UNDERRUN = 1;
localparam int WFAULT_DROP = 2;
localparam int WFAULT_SHORT = 3;
localparam int WFAULT_LONG = 4;
localparam int WFAULT_EDGE = 5;
localparam int WSTATUS_WBUSY = 0;
localparam int WSTATUS_DISCARD = 3;
localparam int WSTATUS_WDONE_LSB = 16;
localparam int WRITE_GATE_SPACING = 64;
localparam int WRITE_READY_LIMIT = 20000;

// Write-chain model and the sector builder's bits
localparam int WS_COUNT = 11;
import "DPI-C" function void wp_dpi_write_user(
  int beat,
  longint data
);
import "DPI-C" function int wp_dpi_write_sector(
  int code_h,
  int book_h,
  input int settings[WS_COUNT]
);
import "DPI-C" function int wp_dpi_write_nrz(int i);
import "DPI-C" function int wp_dpi_write_precomp(int i);
import "DPI-C" function int tb_nrz_bit(int i);

// Zone with its precompensation table
class wr_zone;
  tb_zone zone;
  logic [23:0] pcomp0 = 24'o76543210;
  logic [23:0] pcomp1 = 24'o01234567;
  string code_path;

  function new(tb_zone zone, string code_path);
    this.zone = zone;
    this.code_path = code_path;
  endfunction

  function automatic void settings(output int values[WS_COUNT]);
    values[0]  = int'(zone.size4k);
    values[1]  = zone.pper;
    values[2]  = int'(zone.scr_en);
    values[3]  = int'(zone.scr_seed);
    values[4]  = int'(zone.pre_en);
    values[5]  = zone.pre_len;
    values[6]  = int'(zone.sync_pri);
    values[7]  = int'(zone.sync_bak);
    values[8]  = zone.bak_off;
    values[9]  = int'(pcomp0);
    values[10] = int'(pcomp1);
  endfunction

  // First media bit of the codeword
  function automatic int codeword_start();
    return zone.pre_len + (zone.bak_off > 16 ? zone.bak_off : 16) + 16;
  endfunction
endclass

// One written sector: data sent, stream expected and stream seen
class wr_sector;
  string name;
  wr_zone wz;
  int seed;
  logic [63:0] data[];
  int tlast_beat;
  int extra_beats = 0;
  int next_beat = 0;
  bit model_w[$];
  bit [2:0] model_code[$];
  bit seen_w[$];
  bit [2:0] seen_code[$];
  int empty_pulls = 0;
  int idle_nonzero = 0;
  bit valid_first = 0;
  int gate_cycles = 0;
  int valid_after_end = 0;
  // Cycles of the first beat, the TLAST beat, beat L - 1 and the gate, counted in rising edges
  longint first_beat_cycle = -1;
  longint tlast_cycle = -1;
  longint end_cycle = -1;
  longint gate_rise_cycle = -1;
  longint gate_fall_cycle = -1;

  function new(string name, wr_zone wz, int seed);
    this.name = name;
    this.wz = wz;
    this.seed = seed;
    this.tlast_beat = wz.zone.beats() - 1;
  endfunction

  function automatic int groups();
    return model_w.size() / 4;
  endfunction
endclass

// Waits below poll at the falling edge, because this Verilator evaluates a wait on a class
// member from time zero, before the object exists
// LDPC codes loaded per edge bank, read from their files for the syndrome check
tb_code wr_codes[2];
int wr_code_handle[string];
int wr_seed = 1000;
bit wr_abort = 0;

initial bus.wgate = 1'b0;

// Record the cycle in which irq last rose, seen at the falling edge
longint wr_irq_rise = -1;
bit wr_irq_level = 0;
always @(negedge clk) begin
  if (bus.irq === 1'b1 && !wr_irq_level) wr_irq_rise = bus.cycle;
  wr_irq_level = (bus.irq === 1'b1);
end

// Check that irq rose within four cycles of the cycle that raised the fault
function automatic void wr_check_irq_time(longint fault_cycle, string what);
  check(wr_irq_rise >= fault_cycle && wr_irq_rise <= fault_cycle + 4, $sformatf(
        "%s: irq rises within 4 cycles of cycle %0d (rose at %0d)", what, fault_cycle,
        wr_irq_rise));
endfunction

// Load a code into a bank for both the device and the syndrome check
task automatic wr_load_code(string path, int bank);
  tb_code code = new();
  logic [31:0] entries[$];
  bit refused;
  void'(code.load(path));
  code.entries(entries);
  $display("tb_top:   loading %s into edge bank %0d", path, bank);
  fw.load_table(TABLE_EDGE, bank, entries, code.param(), refused);
  check(!refused, $sformatf("load of %s into edge bank %0d", path, bank));

  // Forget the bank after a refused load, because the record outlives the test and a later
  // test would otherwise skip the load
  if (refused) begin
    bank_code[bank] = -1;
    code_nb[bank] = 0;
    wr_codes[bank] = null;
    return;
  end

  // Open each code file in the model once, because model handles are never released
  if (!wr_code_handle.exists(path)) wr_code_handle[path] = wp_dpi_code_open(path);
  if (wr_code_handle[path] < 0) fail($sformatf("the model cannot open %s", path));
  bank_code[bank] = wr_code_handle[path];
  code_nb[bank] = code.nb;
  wr_codes[bank] = code;
endtask

// Program the shadow set with its precompensation table and commit it
task automatic wr_program(wr_zone wz);
  bit refused;
  fw.program_zone(wz.zone);
  apb.write(REG_Z_PCOMP0, 32'(wz.pcomp0));
  apb.write(REG_Z_PCOMP1, 32'(wz.pcomp1));
  fw.commit(refused);
  check(!refused, "write zone commit accepted");
endtask

// Draw a sector's user data and compute its expected stream
function automatic wr_sector wr_make(wr_zone wz, string name);
  wr_sector ws;
  tb_zone zone = wz.zone;
  int settings[WS_COUNT];
  int length;
  wr_seed++;
  ws = new(name, wz, wr_seed);
  if (tb_sector_build(
          bank_code[zone.ebank],
          zone.bc_en ? bank_book[zone.bc_bank] : -1,
          zone.pper,
          int'(zone.size4k),
          int'(zone.scr_en),
          int'(zone.scr_seed),
          int'(zone.pre_en),
          zone.pre_len,
          int'(zone.sync_pri),
          int'(zone.sync_bak),
          zone.bak_off,
          16,
          0,
          ws.seed
      ) <= 0)
    fail($sformatf("%s: the model could not draw the sector", name));
  ws.data = new[zone.beats()];
  foreach (ws.data[i]) ws.data[i] = tb_user_beat(i);
  wr_expect(ws);
  return ws;
endfunction

// Expected stream of a sector from its data, with beats after an early TLAST as zero
function automatic void wr_expect(wr_sector ws);
  int settings[WS_COUNT];
  int length;
  tb_zone zone = ws.wz.zone;
  foreach (ws.data[i]) wp_dpi_write_user(i, i <= ws.tlast_beat ? longint'(ws.data[i]) : 64'h0);
  ws.wz.settings(settings);
  length = wp_dpi_write_sector(
      bank_code[zone.ebank], zone.bc_en ? bank_book[zone.bc_bank] : -1, settings
  );
  if (length <= 0) fail($sformatf("%s: the write model refused the sector", ws.name));
  ws.model_w.delete();
  ws.model_code.delete();
  for (int i = 0; i < length; i++) begin
    ws.model_w.push_back(1'(wp_dpi_write_nrz(i)));
    ws.model_code.push_back(3'(wp_dpi_write_precomp(i)));
  end
endfunction

// Send a packet on s_axis with random gaps in TVALID, from the next unsent beat
task automatic wr_send(wr_sector ws, int gap_percent = 0, int stop_after = -1);
  int last = (ws.extra_beats > 0) ? ws.data.size() + ws.extra_beats - 1 : ws.tlast_beat;
  int stop = (stop_after >= 0) ? stop_after : last + 1;
  int waited = 0;
  int i;
  for (i = ws.next_beat; i < stop && !wr_abort; i++) begin
    @(negedge clk);
    while (gap_percent > 0 && $urandom_range(99) < gap_percent && !wr_abort) begin
      bus.s_axis_tvalid <= 1'b0;
      @(negedge clk);
    end
    bus.s_axis_tdata <= (i < ws.data.size()) ? ws.data[i] : {32'hDEAD_0000 | 32'(i), 32'(ws.seed)};
    bus.s_axis_tlast <= (i == last);
    bus.s_axis_tvalid <= 1'b1;
    forever begin
      #1;
      if (bus.s_axis_tready === 1'b1 || wr_abort) break;
      if (++waited > WRITE_READY_LIMIT) begin
        fail($sformatf("%s: s_axis_tready low for %0d cycles at beat %0d", ws.name, waited, i));
        wr_abort = 1;
        break;
      end
      @(negedge clk);
    end
    waited = 0;
    if (wr_abort) break;
    if (i == 0) ws.first_beat_cycle = bus.cycle + 1;
    if (i == last) ws.tlast_cycle = bus.cycle + 1;
    if (i == ws.data.size() - 1) ws.end_cycle = bus.cycle + 1;
  end
  ws.next_beat = i;
  @(negedge clk);
  bus.s_axis_tvalid <= 1'b0;
  bus.s_axis_tlast <= 1'b0;
endtask

function automatic bit wr_sent_all(wr_sector ws);
  return ws.next_beat == ((ws.extra_beats > 0) ? ws.data.size() + ws.extra_beats : ws.tlast_beat + 1);
endfunction

// Wait at a falling edge until wphy_valid is high
task automatic wr_wait_valid(int max_cycles, output bit seen);
  seen = 0;
  for (int i = 0; i < max_cycles && !wr_abort; i++) begin
    @(negedge clk);
    #1;
    if (bus.wphy_valid === 1'b1) begin
      seen = 1;
      return;
    end
  end
endtask

// Raise a write gate and pull at the bit rate until every group is taken or the gate drops
task automatic wr_gate(wr_sector ws, real rate_gbps, int drop_after = -1, int extra_cycles = 0);
  real credit = 2.4;
  int pulled = 0;
  int cycles = 0;
  int wanted = ws.groups();
  int limit = (drop_after >= 0) ? drop_after : 4 * wanted + 64;
  bit pull;
  @(negedge clk);
  bus.wgate <= 1'b1;
  ws.gate_rise_cycle = bus.cycle + 1;
  while (cycles < limit && !wr_abort && (pulled < wanted || drop_after >= 0)) begin
    if (credit >= 2.4) begin
      pull = 1;
      credit -= 2.4;
    end else pull = 0;
    credit += rate_gbps;
    bus.wphy_pull <= pull;
    #1;
    if (cycles == 0) ws.valid_first = (bus.wphy_valid === 1'b1);
    if (bus.wphy_valid !== 1'b1 && (bus.wphy_nrz !== 4'h0 || bus.wphy_precomp !== 12'h0))
      ws.idle_nonzero++;
    if (pull && bus.wphy_valid === 1'b1) begin
      for (int i = 0; i < 4; i++) begin
        ws.seen_w.push_back(bus.wphy_nrz[i]);
        ws.seen_code.push_back(bus.wphy_precomp[3*i+:3]);
      end
      pulled++;
    end else if (pull) ws.empty_pulls++;
    cycles++;
    @(negedge clk);
  end

  // Hold the gate a little after the last group when asked
  repeat (extra_cycles) begin
    bus.wphy_pull <= 1'b1;
    #1;
    if (bus.wphy_valid === 1'b1) ws.valid_after_end++;
    @(negedge clk);
  end
  bus.wgate <= 1'b0;
  bus.wphy_pull <= 1'b0;
  ws.gate_fall_cycle = bus.cycle + 1;
  ws.gate_cycles = cycles;
endtask

// Wait for the sector's prefill, then write it and keep the gate spacing
task automatic wr_write(wr_sector ws, real rate_gbps);
  bit seen;
  wr_wait_valid(ws.wz.zone.size4k ? 20000 : 6000, seen);
  check(seen, $sformatf("%s: wphy_valid rises before its gate", ws.name));
  if (!seen) begin
    wr_abort = 1;
    return;
  end
  wr_gate(ws, rate_gbps);
  repeat (WRITE_GATE_SPACING) @(negedge clk);
endtask

// Compare the stream seen at the PHY with the model, bit for bit
function automatic void wr_compare(wr_sector ws);
  int bad_w = 0;
  int bad_code = 0;
  int first_w = -1;
  int first_code = -1;
  check_eq($sformatf("%s bits pulled", ws.name), ws.seen_w.size(), ws.model_w.size());
  for (int i = 0; i < ws.seen_w.size() && i < ws.model_w.size(); i++) begin
    if (ws.seen_w[i] !== ws.model_w[i]) begin
      if (first_w < 0) first_w = i;
      bad_w++;
    end
    if (ws.seen_code[i] !== ws.model_code[i]) begin
      if (first_code < 0) first_code = i;
      bad_code++;
    end
  end
  if (first_w >= 0)
    $display("tb_top:     %s: first NRZ difference at bit %0d of %0d (codeword starts at %0d)",
             ws.name, first_w, ws.model_w.size(), ws.wz.codeword_start());
  if (first_code >= 0)
    $display("tb_top:     %s: first precompensation difference at bit %0d: model %0d, device %0d",
             ws.name, first_code, ws.model_code[first_code], ws.seen_code[first_code]);
  check(bad_w == 0, $sformatf("%s NRZ bits match the model (%0d differ)", ws.name, bad_w));
  check(bad_code == 0, $sformatf(
        "%s precompensation codes match the model (%0d differ)", ws.name, bad_code));
  check(ws.empty_pulls == 0, $sformatf(
        "%s no pull found wphy_valid low in the gate (%0d did)", ws.name, ws.empty_pulls));
  check(ws.valid_after_end == 0, $sformatf(
        "%s wphy_valid low while the gate stays high after the last group (%0d cycles not)",
        ws.name, ws.valid_after_end));
  check(ws.idle_nonzero == 0, $sformatf(
        "%s wphy_nrz and wphy_precomp zero while wphy_valid is low (%0d cycles not)",
        ws.name, ws.idle_nonzero));
endfunction

// Parity pattern q(0) .. q(n - 1), from a 15-bit LFSR loaded with all ones that shifts left,
// puts out bit 14 and takes in bit 14 xor bit 13
function automatic void wr_parity_pattern(int n, ref bit q[]);
  logic [14:0] state = 15'h7FFF;
  q = new[n];
  for (int i = 0; i < n; i++) begin
    q[i] = state[14];
    state = {state[13:0], state[14] ^ state[13]};
  end
endfunction

// Unsatisfied checks of the written codeword, from the loaded base matrix, with or without the
// parity pattern taken off the parity columns
function automatic int wr_syndrome(wr_sector ws, bit remove_pattern = 1);
  tb_zone zone = ws.wz.zone;
  tb_code code = wr_codes[zone.ebank];
  int start = ws.wz.codeword_start();
  int systematic = code.nb - code.mb;
  int column[] = new[code.nb];
  bit bits[] = new[code.nb * `WP_Z];
  bit pattern[];
  bit parity[`WP_Z];
  int placed_sys = 0;
  int placed_par = 0;
  int run = 0;
  int unsat = 0;
  bit previous;

  // Column of each media block
  for (int b = 0; b < code.nb; b++) begin
    bit take_parity = placed_par < code.mb &&
        (placed_sys == systematic || (zone.pper > 0 && run == zone.pper));
    column[b] = take_parity ? systematic + placed_par : placed_sys;
    if (take_parity) begin
      placed_par++;
      run = 0;
    end else begin
      placed_sys++;
      run++;
    end
  end

  // Media codeword bits by column, undoing the precoder
  if (ws.seen_w.size() < start + code.nb * `WP_Z) return -1;
  previous = ws.seen_w[start-1];
  for (int k = 0; k < code.nb * `WP_Z; k++) begin
    bit x = ws.seen_w[start+k];
    bit c = zone.pre_en ? (x ^ previous) : x;
    previous = x;
    bits[column[k/`WP_Z]*`WP_Z+k%`WP_Z] = c;
  end

  // Take the pattern off bit r of parity column K + j, which carries q(384 j + r)
  if (remove_pattern) begin
    wr_parity_pattern(code.mb * `WP_Z, pattern);
    foreach (pattern[n]) bits[systematic*`WP_Z+n] ^= pattern[n];
  end

  // Sum each check row over the layer's circulants
  foreach (parity[r]) parity[r] = 0;
  foreach (code.columns[e]) begin
    for (int r = 0; r < `WP_Z; r++)
      parity[r] ^= bits[code.columns[e]*`WP_Z+(r+code.shifts[e])%`WP_Z];
    if (code.layer_end[e]) begin
      foreach (parity[r]) begin
        unsat += int'(parity[r]);
        parity[r] = 0;
      end
    end
  end
  return unsat;
endfunction

// The written codeword has zero syndrome once the parity pattern is taken off, and its parity
// blocks as written carry the pattern, so the same bits taken as they are fail some checks
function automatic void wr_check_syndrome(wr_sector ws);
  int unsat = wr_syndrome(ws, 1);
  int raw = wr_syndrome(ws, 0);
  check(unsat == 0, $sformatf(
        "%s written codeword has zero syndrome without the parity pattern (%0d unsatisfied)",
        ws.name, unsat));
  check(raw > 0, $sformatf(
        "%s written parity carries the parity pattern (%0d checks unsatisfied as written)",
        ws.name, raw));
endfunction

// Put the written stream on the track and expect its data back through the read path
function automatic tb_sector wr_place_readback(wr_sector ws, int gap_cycles = GAP_CYCLES);
  tb_zone zone = ws.wz.zone;
  tb_sector sector = new({ws.name, "_read"}, zone);
  int head = ws.wz.codeword_start() + zone.nb * `WP_Z;
  int post = ws.seen_w.size() - head;
  int bits;
  if (post < 0) begin
    fail($sformatf("%s: only %0d bits written, nothing to read back", ws.name, ws.seen_w.size()));
    return null;
  end
  bits = tb_sector_build(
      bank_code[zone.ebank],
      zone.bc_en ? bank_book[zone.bc_bank] : -1,
      zone.pper,
      int'(zone.size4k),
      int'(zone.scr_en),
      int'(zone.scr_seed),
      int'(zone.pre_en),
      zone.pre_len,
      int'(zone.sync_pri),
      int'(zone.sync_bak),
      zone.bak_off,
      post,
      0,
      ws.seed
  );
  if (bits != ws.seen_w.size()) begin
    fail($sformatf("%s: track sector of %0d bits for %0d written", ws.name, bits, ws.seen_w.size()));
    return null;
  end

  // Replace the builder's bits with the written ones
  for (int i = 0; i < bits; i++) if (tb_nrz_bit(i) != int'(ws.seen_w[i])) tb_sector_flip(i);
  sector.media_bits = bits;
  sector.data = new[ws.data.size()];
  foreach (sector.data[i]) sector.data[i] = (i <= ws.tlast_beat) ? ws.data[i] : 64'h0;
  sector.exact = 1;
  sector.model_check = 0;
  place_sector(sector, gap_cycles);
  return sector;
endfunction

// Read WFAULT and the WFAULT interrupt, then clear both
task automatic wr_expect_faults(logic [5:0] expected, string what);
  logic [31:0] data;
  apb.read(REG_WFAULT, data);
  check_eq($sformatf("%s: WFAULT", what), data[5:0], expected);
  apb.read(REG_IRQ_STATUS, data);
  check_eq($sformatf("%s: WFAULT interrupt", what), data[`WP_IRQ_WFAULT], expected != 0);
  apb.write(REG_WFAULT, 32'h3F);
  apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_WFAULT);
endtask

task automatic wr_expect_wdone(int expected, string what);
  logic [31:0] data;
  apb.read(REG_WSTATUS, data);
  check_eq($sformatf("%s: WDONE", what), data[WSTATUS_WDONE_LSB+:16], expected);
  check_eq($sformatf("%s: WBUSY", what), data[WSTATUS_WBUSY], 1'b0);
endtask

// Zones used by the write tests
function automatic wr_zone wr_zone_512(real rate_gbps = 2.2, int pper = 0);
  tb_zone zone = default_zone(rate_gbps);
  wr_zone wz = new(zone, "tests/cases/code_512.code");
  zone.pper = pper;
  return wz;
endfunction

function automatic wr_zone wr_zone_4k(real rate_gbps = 2.2, int pper = 0);
  tb_zone zone = zone_4k(rate_gbps);
  wr_zone wz = new(zone, "tests/cases/code_4k.code");
  zone.pper = pper;
  return wz;
endfunction

// Settings of the Lorentzian channel with the EEPR4 target
function automatic wr_zone wr_zone_eepr4(real rate_gbps);
  wr_zone wz = wr_zone_512(rate_gbps);
  wz.zone.target = '{12, 24, 0, -24, -12};
  return wz;
endfunction

// Load the zone's tables and make it the armed set
task automatic wr_setup(wr_zone wz);
  // Skip the load only if this loader put the same code there, since other tests load banks too
  if (bank_code[wz.zone.ebank] < 0 || !wr_code_handle.exists(wz.code_path) ||
      bank_code[wz.zone.ebank] != wr_code_handle[wz.code_path] || wr_codes[wz.zone.ebank] == null)
    wr_load_code(wz.code_path, wz.zone.ebank);
  wr_program(wz);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_WFAULT);
endtask

// Write sectors one after the other, then read them all back
task automatic wr_write_and_read(wr_zone wz, int sectors, string stem, int gap_percent = 0);
  wr_sector list[$];
  for (int i = 0; i < sectors; i++) list.push_back(wr_make(wz, $sformatf("%s_%0d", stem, i)));
  fork
    foreach (list[i]) wr_send(list[i], gap_percent);
    foreach (list[i]) wr_write(list[i], wz.zone.rate_gbps);
  join
  foreach (list[i]) begin
    wr_compare(list[i]);
    wr_check_syndrome(list[i]);
  end
  wr_expect_faults(5'h0, stem);
  foreach (list[i]) void'(wr_place_readback(list[i]));
  drain(sectors * (wz.zone.size4k ? 60000 : 12000) + 20000);
endtask

// One 512-byte sector at 2.2 Gb/s, bit for bit, syndrome and read back
task automatic test_write_encode_512();
  wr_zone wz = wr_zone_512(2.2, 3);
  wr_setup(wz);
  wr_write_and_read(wz, 1, "encode_512");
  wr_expect_wdone(1, "one sector written");
endtask

// 4 KiB sectors at 2.2 Gb/s on the tanh channel
task automatic test_write_readback_4k();
  wr_zone wz = wr_zone_4k(2.2, 11);
  wr_setup(wz);
  wr_write_and_read(wz, 2, "readback_4k");
endtask

// 512-byte sectors with the precoder and layout at the end
task automatic test_write_readback_512();
  wr_zone wz = wr_zone_512(2.2);
  wz.zone.pre_en = 1;
  wr_setup(wz);
  wr_write_and_read(wz, 3, "readback_512");
endtask

// 0.9 Gb/s on the Lorentzian channel with the EEPR4 target
task automatic test_write_eepr4_0g9();
  wr_zone wz = wr_zone_eepr4(0.9);
  open_track(0.9, CH_LORENTZ, 2.5);

  // Design the equalizer, because the band-limited path no longer passes the raw response
  design_front_end(wz.zone, CH_LORENTZ, 2.5);
  wr_setup(wz);
  wr_write_and_read(wz, 1, "eepr4_0g9");
endtask

// MTR block code with its branch table, precoded
task automatic test_write_mtr();
  wr_zone wz = new(default_zone(2.2), "tests/cases/code_mtr.code");
  wz.zone.nb = 20;
  wz.zone.mb = 4;
  wz.zone.bc_en = 1;
  wz.zone.bc_m = 6;
  wz.zone.bc_n = 8;
  wz.zone.coded = ((4096 + 5) / 6) * 8;
  wz.zone.bt_en = 1;
  wz.zone.bt_len = 8;
  wz.zone.pre_en = 1;
  wz.zone.pper = 4;
  wr_load_code(wz.code_path, 0);
  load_branch_file("tests/cases/mtr_branch.bt", 0);
  load_codebook_file("tests/cases/mtr_a.cb", 0);
  wr_program(wz);
  wr_write_and_read(wz, 2, "mtr");
endtask

// Back-to-back writes at the bit rate with random gaps in TVALID
task automatic test_write_back_to_back();
  wr_zone wz = wr_zone_512(2.2, 5);
  wr_setup(wz);
  wr_write_and_read(wz, 6, "b2b_512", 30);

  // Load the 4 KiB code into the other bank, because OPEN of the active zone's bank is refused
  wz = wr_zone_4k(2.2);
  wz.zone.ebank = 1;
  wr_setup(wz);
  wr_write_and_read(wz, 3, "b2b_4k", 20);
endtask

// A commit between a sector's first beat and its gate does not change the sector
task automatic test_write_zone_change();
  wr_zone zone_a = wr_zone_512(2.2, 3);
  wr_zone zone_b = wr_zone_4k(2.2, 11);
  wr_sector first;
  wr_sector second;
  tb_sector read_first;
  zone_b.zone.ebank = 1;
  zone_b.zone.scr_seed = 16'h1357;
  zone_b.pcomp0 = 24'o12345670;
  wr_load_code(zone_a.code_path, 0);
  wr_load_code(zone_b.code_path, 1);
  wr_program(zone_a);
  first = wr_make(zone_a, "zone_a");
  second = wr_make(zone_b, "zone_b");

  // Commit the next zone after the first sector's first beat
  fork
    wr_send(first, 10);
    begin
      while (!(first.first_beat_cycle >= 0 || wr_abort)) @(negedge clk);
      wr_program(zone_b);
    end
  join
  wr_write(first, 2.2);
  wr_send(second, 10);
  wr_write(second, 2.2);
  wr_compare(first);
  wr_check_syndrome(first);
  wr_compare(second);
  wr_check_syndrome(second);
  wr_expect_faults(5'h0, "zone change");

  // Read each back under its own zone
  wr_program(zone_a);
  read_first = wr_place_readback(first);
  wait_gate_count(1, 40000);
  wr_program(zone_b);
  void'(wr_place_readback(second));
  drain(100000);
endtask

// Pull from the first cycle of back-to-back gates, and drop one gate mid-sector
task automatic test_write_gate_pull();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector list[$];
  wr_setup(wz);
  for (int i = 0; i < 4; i++) list.push_back(wr_make(wz, $sformatf("gate_pull_%0d", i)));
  fork
    foreach (list[i]) wr_send(list[i]);
    begin
      // Wait out the spec's prefill bound, never looking at wphy_valid
      while (!(list[0].tlast_cycle >= 0 || wr_abort)) @(negedge clk);
      repeat (1001) @(negedge clk);
      for (int i = 0; i < 4; i++) begin
        if (i == 2) wr_gate(list[i], 2.2, 100);
        else wr_gate(list[i], 2.4);
        repeat (WRITE_GATE_SPACING) @(negedge clk);
        if (i == 2) wr_check_irq_time(list[i].gate_fall_cycle, "DROP");
        if (i < 3) begin
          while (!(list[i+1].tlast_cycle >= 0 || wr_abort)) @(negedge clk);
          repeat (1001) @(negedge clk);
        end
      end
    end
  join
  foreach (list[i]) check(list[i].valid_first, $sformatf(
                          "%s wphy_valid high in the first gate cycle", list[i].name));
  foreach (list[i]) begin
    if (i == 2) continue;
    wr_compare(list[i]);
    wr_check_syndrome(list[i]);
  end
  check(list[2].seen_w.size() < list[2].model_w.size(), "dropped sector was not written whole");
  wr_expect_faults(5'h1 << WFAULT_DROP, "gate dropped mid-sector");
  wr_expect_wdone(3, "three whole sectors");
  foreach (list[i]) if (i != 2) void'(wr_place_readback(list[i]));
  drain(60000);
endtask

// A gate before the sector is encoded, with and without a sector in flight
task automatic test_write_fault_early();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector early;
  wr_sector half;
  wr_sector after;
  bit seen;
  wr_setup(wz);

  // Gate with no sector in flight
  early = wr_make(wz, "early_empty");
  wr_gate(early, 2.2, 40);
  check(!early.valid_first, "no valid data for a gate with no sector");
  wr_check_irq_time(early.gate_rise_cycle, "EARLY with no sector");
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  wr_expect_faults(5'h1 << WFAULT_EARLY, "gate with no sector");

  // Gate two cycles after the last beat; a core that has already encoded the sector writes it
  early = wr_make(wz, "early_encoding");
  wr_send(early);
  wr_gate(early, 2.2);
  $display("tb_top:   wphy_valid %s in the first cycle of the early gate",
           early.valid_first ? "high" : "low");
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  if (early.valid_first) begin
    wr_compare(early);
    wr_expect_faults(5'h0, "gate after an encoded sector");
  end else begin
    check(early.seen_w.size() == 0, "nothing written after an early gate");
    wr_check_irq_time(early.gate_rise_cycle, "EARLY before encoding");
    wr_expect_faults(5'h1 << WFAULT_EARLY, "gate before the sector is encoded");
  end

  // Gate in the middle of a packet; the rest of the packet is discarded
  half = wr_make(wz, "early_half");
  wr_send(half, 0, 20);
  wr_gate(half, 2.2, 40);
  wr_check_irq_time(half.gate_rise_cycle, "EARLY in mid-packet");
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  wr_send(half);
  check(wr_sent_all(half), "rest of the drained packet accepted");
  check(half.seen_w.size() == 0, "nothing written for the drained packet");
  wr_expect_faults(5'h1 << WFAULT_EARLY, "gate in the middle of a packet");

  // The next sector is unharmed
  after = wr_make(wz, "after_early");
  wr_send(after, 20);
  wr_write(after, 2.2);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(5'h0, "sector after the early gates");
  wr_expect_wdone(early.valid_first ? 2 : 1, "sectors written whole");
  void'(wr_place_readback(after));
  drain(40000);
endtask

// The PHY pulls every cycle, so the core must supply a group per cycle with no underrun
task automatic test_write_full_rate();
  wr_zone wz = wr_zone_4k(2.2);
  wr_sector ws;
  wr_sector after;
  wr_setup(wz);
  ws = wr_make(wz, "full_rate");
  after = wr_make(wz, "after_full_rate");
  fork
    begin
      wr_send(ws, 0);
      wr_send(after, 25);
    end
    begin
      wr_write(ws, 2.4);
      wr_write(after, 2.2);
    end
  join
  check(ws.gate_cycles == ws.groups(), $sformatf(
        "full-rate sector pulled in %0d cycles for %0d groups", ws.gate_cycles, ws.groups()));
  wr_compare(ws);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(5'h0, "full-rate pulling");
  void'(wr_place_readback(ws));
  void'(wr_place_readback(after));
  drain(120000);
endtask

// A gate dropped mid-sector, and a gate held after the last group
task automatic test_write_fault_drop();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector dropped;
  wr_sector held;
  wr_sector after;
  bit seen;
  wr_setup(wz);
  dropped = wr_make(wz, "dropped");
  held = wr_make(wz, "held_gate");
  after = wr_make(wz, "after_drop");
  fork
    begin
      wr_send(dropped);
      wr_send(held, 15);
      wr_send(after, 15);
    end
    begin
      wr_wait_valid(6000, seen);
      wr_gate(dropped, 2.2, 300);
      repeat (WRITE_GATE_SPACING) @(negedge clk);
      wr_check_irq_time(dropped.gate_fall_cycle, "DROP");
      wr_wait_valid(6000, seen);
      wr_gate(held, 2.2, -1, 40);
      repeat (WRITE_GATE_SPACING) @(negedge clk);
      wr_write(after, 2.2);
    end
  join
  check(dropped.seen_w.size() > 0 && dropped.seen_w.size() < dropped.model_w.size(),
        $sformatf("dropped sector wrote %0d of %0d bits", dropped.seen_w.size(),
                  dropped.model_w.size()));
  wr_compare(held);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(5'h1 << WFAULT_DROP, "gate dropped mid-sector");
  wr_expect_wdone(2, "sectors written whole");
  void'(wr_place_readback(held));
  void'(wr_place_readback(after));
  drain(40000);
endtask

// A flush after beat 200 of a 4 KiB packet discards the rest of that packet
task automatic test_write_flush_mid_packet();
  wr_zone wz = wr_zone_4k(2.2);
  wr_sector flushed;
  wr_sector after;
  logic [31:0] data;
  wr_setup(wz);
  flushed = wr_make(wz, "flushed");
  after = wr_make(wz, "after_flush");
  wr_send(flushed, 0, 200);
  apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);
  apb.read(REG_WSTATUS, data);
  check(data[WSTATUS_DISCARD] === 1'b1, "DISCARD set while the flushed packet is open");
  wr_send(flushed, 10);
  check(wr_sent_all(flushed), "rest of the flushed packet accepted");
  apb.read(REG_WSTATUS, data);
  check(data[WSTATUS_DISCARD] === 1'b0, "DISCARD clear after the flushed packet's TLAST");
  check(data[WSTATUS_WBUSY] === 1'b0, "no write sector in flight after the flush");
  wr_send(after, 10);
  wr_write(after, 2.2);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(5'h0, "flush in mid-packet");
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, "FLUSH interrupt",
                  32'h1 << `WP_IRQ_FLUSH);
  wr_expect_wdone(1, "only the sector after the flush");
  void'(wr_place_readback(after));
  drain(80000);
endtask

// Short and long packets as the specification defines them
task automatic test_write_wrong_length();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector short_packet;
  wr_sector long_packet;
  wr_sector after;
  wr_setup(wz);

  // TLAST early: the rest of the sector is zero user data
  short_packet = wr_make(wz, "short_packet");
  short_packet.tlast_beat = 40;
  wr_expect(short_packet);
  wr_send(short_packet, 10);
  wr_write(short_packet, 2.2);
  wr_compare(short_packet);
  wr_check_syndrome(short_packet);
  wr_check_irq_time(short_packet.tlast_cycle, "SHORT");
  wr_expect_faults(5'h1 << WFAULT_SHORT, "short packet");

  // No TLAST on the last beat: six more beats are discarded
  long_packet = wr_make(wz, "long_packet");
  long_packet.extra_beats = 6;
  after = wr_make(wz, "after_long");
  wr_send(long_packet, 10);
  wr_send(after, 10);
  wr_write(long_packet, 2.2);
  wr_write(after, 2.2);
  wr_compare(long_packet);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_check_irq_time(long_packet.end_cycle, "LONG");
  wr_expect_faults(5'h1 << WFAULT_LONG, "long packet");
  void'(wr_place_readback(short_packet));
  void'(wr_place_readback(long_packet));
  void'(wr_place_readback(after));
  drain(60000);
endtask

// Reset in the middle of a write gate and a packet, with an access in the first cycle after
task automatic test_write_reset_traffic();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector cut_short;
  wr_sector pending;
  wr_sector after;
  logic [31:0] data;
  bit error;
  bit done;
  bit seen;
  int busy_ready = 0;
  int busy_valid = 0;
  wr_setup(wz);
  cut_short = wr_make(wz, "reset_writing");
  pending = wr_make(wz, "reset_pending");
  wr_send(cut_short);
  wr_wait_valid(6000, seen);

  // Reset while a gate is open and the next packet is half sent
  fork
    wr_gate(cut_short, 2.2, 400);
    wr_send(pending, 50);
  join_none
  repeat (100) @(negedge clk);
  $display("tb_top:   resetting under write traffic");
  bus.rst_n <= 1'b0;
  wr_abort = 1;
  wait fork;
  wr_abort = 0;
  check(pending.next_beat > 0 && !wr_sent_all(pending), $sformatf(
        "reset came in the middle of a packet (beat %0d)", pending.next_beat));
  check(cut_short.seen_w.size() > 0 && cut_short.seen_w.size() < cut_short.model_w.size(),
        "reset came in the middle of a gate");

  // Offer a beat and a pull in every reset cycle
  @(negedge clk);
  bus.wgate <= 1'b0;
  bus.s_axis_tvalid <= 1'b1;
  bus.s_axis_tdata <= 64'h0;
  bus.wphy_pull <= 1'b1;
  repeat (8) begin
    @(negedge clk);
    #1;
    if (bus.s_axis_tready !== 1'b0) busy_ready++;
    if (bus.wphy_valid !== 1'b0) busy_valid++;
  end
  check(busy_ready == 0, $sformatf("s_axis_tready low during reset (%0d cycles not)", busy_ready));
  check(busy_valid == 0, $sformatf("wphy_valid low during reset (%0d cycles not)", busy_valid));
  bus.s_axis_tvalid <= 1'b0;
  bus.wphy_pull <= 1'b0;
  formatter.reset();
  scoreboard.reset();
  reset_cycle = bus.cycle + 1;
  bus.rst_n <= 1'b1;
  apb.access(1'b0, REG_WSTATUS, 32'h0, data, error, done, 1);
  check(done && !error, "WSTATUS read in the first cycle after reset");
  check_eq("WSTATUS clear after reset under write traffic", data, 32'h0);
  apb.expect_read(REG_WFAULT, 32'h0, "WFAULT clear after reset");

  // Tables survive the reset; commit again and write a whole sector
  open_track(2.2);
  wr_program(wz);
  after = wr_make(wz, "after_reset");
  wr_send(after, 10);
  wr_write(after, 2.2);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(5'h0, "after reset");
  wr_expect_wdone(1, "one sector since reset");
  void'(wr_place_readback(after));
  drain(40000);
endtask

// Write sectors, then read them among sectors built by the model
task automatic test_write_then_read();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector list[$];
  wr_setup(wz);
  for (int i = 0; i < 2; i++) list.push_back(wr_make(wz, $sformatf("written_%0d", i)));
  fork
    foreach (list[i]) wr_send(list[i], 20);
    foreach (list[i]) wr_write(list[i], 2.2);
  join
  foreach (list[i]) wr_compare(list[i]);
  send_sector(wz.zone, "model_0", 1);
  void'(wr_place_readback(list[0]));
  send_sector(wz.zone, "model_1", 1);
  void'(wr_place_readback(list[1]));
  drain(60000);
endtask

// Time from a 4 KiB sector's TLAST to wphy_valid, with parity spread and at the end
task automatic test_write_encode_time();
  wr_zone zones[2];
  int worst = 0;
  zones[0] = wr_zone_4k(2.2, 11);
  zones[1] = wr_zone_4k(2.2, 0);
  foreach (zones[z]) begin
    wr_sector ws;
    longint ready = -1;
    int encode;
    int budget;
    wr_setup(zones[z]);
    ws = wr_make(zones[z], $sformatf("encode_time_pper%0d", zones[z].zone.pper));

    // Send the packet at full rate and watch for wphy_valid from its TLAST on
    fork
      wr_send(ws);
      for (int c = 0; c < 40000 && !wr_abort; c++) begin
        @(negedge clk);
        #1;
        if (ws.tlast_cycle >= 0 && bus.wphy_valid === 1'b1) begin
          ready = bus.cycle;
          break;
        end
      end
    join
    check(ready >= 0, $sformatf("%s: wphy_valid rises after TLAST", ws.name));
    if (ready < 0) return;

    // Budget is half the written sector's time at 2.2 Gb/s (3.67 bits per cycle)
    encode = int'(ready - ws.tlast_cycle);
    budget = (ws.model_w.size() * 3) / 22;
    if (encode > worst) worst = encode;
    $display("tb_top:   %s: intake %0d cycles for %0d beats, wphy_valid %0d cycles after TLAST",
             ws.name, ws.tlast_cycle - ws.first_beat_cycle + 1, ws.data.size(), encode);
    check(encode <= 4000, $sformatf(
          "%s: wphy_valid within the specification's 4000 cycles of TLAST (%0d)", ws.name, encode));
    check(encode < budget, $sformatf(
          "%s: encoding within half a sector time at 2.2 Gb/s (%0d against %0d cycles)", ws.name,
          encode, budget));

    // Write it and check the stream
    wr_gate(ws, 2.2);
    repeat (WRITE_GATE_SPACING) @(negedge clk);
    wr_compare(ws);
    wr_check_syndrome(ws);
  end
  $display("tb_top:   LDPC encoder, 4 KiB sector at 2.2 Gb/s: %0d cycles from TLAST to wphy_valid",
           worst);
  wr_expect_faults(5'h0, "encode time");
  wr_expect_wdone(2, "two sectors written");
endtask

// A gate held high through reset is a rising edge with no sector in the first cycle after it
task automatic test_write_reset_gate();
  wr_zone wz = wr_zone_512(2.2);
  wr_sector lost;
  wr_sector after;
  logic [31:0] data;
  bit error;
  bit done;
  bit seen;
  int reset_valid = 0;
  int gate_valid = 0;
  longint first_cycle;
  wr_setup(wz);
  lost = wr_make(wz, "reset_prefilled");
  wr_send(lost);
  wr_wait_valid(6000, seen);
  check(seen, "sector prefilled before the reset");

  // Raise the gate and pull through the reset
  @(negedge clk);
  $display("tb_top:   resetting with the write gate high");
  bus.rst_n <= 1'b0;
  bus.wgate <= 1'b1;
  bus.wphy_pull <= 1'b1;
  repeat (RESET_CYCLES) begin
    @(negedge clk);
    #1;
    if (bus.wphy_valid !== 1'b0) reset_valid++;
  end
  check(reset_valid == 0, $sformatf("wphy_valid low during reset (%0d cycles not)", reset_valid));
  formatter.reset();
  scoreboard.reset();
  reset_cycle = bus.cycle + 1;
  first_cycle = bus.cycle + 1;
  bus.rst_n <= 1'b1;

  // Enable the interrupt in the first cycle after reset, then keep the gate and the pulls
  apb.access(1'b1, REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_WFAULT, data, error, done, 1);
  check(done && !error, "IRQ_ENABLE write in the first cycle after reset");
  repeat (40) begin
    @(negedge clk);
    #1;
    if (bus.wphy_valid !== 1'b0) gate_valid++;
  end
  bus.wgate <= 1'b0;
  bus.wphy_pull <= 1'b0;
  check(gate_valid == 0, $sformatf(
        "wphy_valid low in the gate that spans the reset (%0d cycles not)", gate_valid));
  wr_check_irq_time(first_cycle, "EARLY at the end of reset");
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  wr_expect_faults(5'h1 << WFAULT_EARLY, "gate high in the first cycle after reset");
  wr_expect_wdone(0, "no sector written across the reset");

  // Tables survive the reset; commit again and write a whole sector
  open_track(2.2);
  wr_program(wz);
  after = wr_make(wz, "after_reset_gate");
  wr_send(after, 10);
  wr_write(after, 2.2);
  wr_compare(after);
  wr_check_syndrome(after);
  wr_expect_faults(5'h0, "sector after the reset");
  wr_expect_wdone(1, "one sector since reset");
  void'(wr_place_readback(after));
  drain(40000);
endtask

// Load the first layers of a code file into an edge bank, leaving the later entries of the bank
// as they were
task automatic wr_load_layers(string path, int bank, int layers);
  tb_code code = new();
  logic [31:0] entries[$];
  int closed = 0;
  bit refused;
  void'(code.load(path));
  foreach (code.columns[i]) begin
    if (closed == layers) break;
    entries.push_back(code.entry(i));
    if (code.layer_end[i]) closed++;
  end
  $display("tb_top:   loading %0d edges (%0d layers) of %s into edge bank %0d", entries.size(),
           layers, path, bank);
  fw.load_table(TABLE_EDGE, bank, entries, code.param(), refused);
  check(!refused, $sformatf("short edge list accepted into bank %0d", bank));
endtask

// Write one sector of a zone, so that its gate edge makes the zone active and frees the bank of
// the zone before it
task automatic wr_activate(wr_zone wz, string name);
  wr_sector ws = wr_make(wz, name);
  fork
    wr_send(ws);
    wr_write(ws, wz.zone.rate_gbps);
  join
  wr_compare(ws);
  wr_expect_faults(6'h0, name);
endtask

// Count the NRZ bits of a sector that differ from its model stream outside the parity blocks
function automatic int wr_outside_parity(wr_sector ws, int parity_first, int parity_end);
  int bad = 0;
  for (int i = 0; i < ws.seen_w.size() && i < ws.model_w.size(); i++) begin
    if ((i < parity_first || i >= parity_end) && ws.seen_w[i] !== ws.model_w[i]) bad++;
  end
  return bad;
endfunction

// A write whose MB exceeds the layers of the edge list in its bank. Bank 1 holds two of the four
// layers of the 512-byte code, once over the rest of the same code and once over the 4 KiB code.
// Each write must raise WFAULT.EDGE, keep every bit outside the parity blocks as the model writes
// it, and give the same parity both times, so no stale entry reaches it.
task automatic test_write_edge_list_short();
  wr_zone home = wr_zone_512(2.2);
  wr_zone short_zone = wr_zone_512(2.2);
  wr_sector whole;
  wr_sector over_own;
  wr_sector over_other;
  int parity_first;
  int parity_end;
  int differ = 0;
  int short_handle;
  tb_code short_code;
  short_zone.zone.ebank = 1;
  wr_setup(home);
  parity_first = short_zone.codeword_start() + (short_zone.zone.nb - short_zone.zone.mb) * `WP_Z;
  parity_end = short_zone.codeword_start() + short_zone.zone.nb * `WP_Z;

  // Whole list, for reference
  wr_load_code(short_zone.code_path, 1);
  short_handle = bank_code[1];
  short_code = wr_codes[1];
  wr_program(short_zone);
  whole = wr_make(short_zone, "edge_whole");
  fork
    wr_send(whole);
    wr_write(whole, 2.2);
  join
  wr_compare(whole);
  wr_check_syndrome(whole);
  wr_expect_faults(6'h0, "whole edge list");

  // Two layers over the rest of the same code
  wr_program(home);
  wr_activate(home, "edge_home_0");
  wr_load_layers(short_zone.code_path, 1, 2);
  wr_program(short_zone);
  over_own = wr_make(short_zone, "edge_short_own");
  over_own.data = whole.data;
  wr_expect(over_own);
  fork
    wr_send(over_own);
    wr_write(over_own, 2.2);
  join
  check_eq("edge_short_own bits pulled", over_own.seen_w.size(), over_own.model_w.size());
  check_eq("edge_short_own bits outside the parity match the model",
           wr_outside_parity(over_own, parity_first, parity_end), 0);
  wr_expect_faults(6'h1 << WFAULT_EDGE, "edge list short of layers over its own code");

  // Two layers over the 4 KiB code
  wr_program(home);
  wr_activate(home, "edge_home_1");
  wr_load_code("tests/cases/code_4k.code", 1);
  wr_load_layers(short_zone.code_path, 1, 2);

  // The model still writes the 512-byte code, which fixes every bit but the parity
  bank_code[1] = short_handle;
  code_nb[1] = short_code.nb;
  wr_codes[1] = short_code;
  wr_program(short_zone);
  over_other = wr_make(short_zone, "edge_short_other");
  over_other.data = whole.data;
  wr_expect(over_other);
  fork
    wr_send(over_other);
    wr_write(over_other, 2.2);
  join
  check_eq("edge_short_other bits pulled", over_other.seen_w.size(), over_other.model_w.size());
  check_eq("edge_short_other bits outside the parity match the model",
           wr_outside_parity(over_other, parity_first, parity_end), 0);
  wr_expect_faults(6'h1 << WFAULT_EDGE, "edge list short of layers over another code");
  for (int i = parity_first; i < parity_end && i < over_own.seen_w.size() &&
       i < over_other.seen_w.size(); i++) begin
    if (over_own.seen_w[i] !== over_other.seen_w[i]) differ++;
  end
  check_eq("parity of a short list does not depend on the stale entries", differ, 0);

  // Leave bank 1 unknown to the loaders, because it no longer holds a whole code
  wr_program(home);
  wr_activate(home, "edge_home_2");
  bank_code[1] = -1;
  code_nb[1] = 0;
  wr_codes[1] = null;
endtask

// Raise wgate alone for a number of cycles, with no pull
task automatic pulse_wgate(int cycles);
  @(negedge clk);
  bus.wgate <= 1'b1;
  repeat (cycles) @(negedge clk);
  bus.wgate <= 1'b0;
endtask

// A COMMIT and a wgate edge while a read sector's gate edge is still on its way through the
// front end. The wgate edge activates the new zone, and the sector keeps the settings of its
// own rgate edge.
task automatic test_zone_commit_wgate();
  tb_zone zone_a = default_zone(2.2);
  tb_zone zone_b = default_zone(1.5);
  tb_zone zone_c = default_zone(2.2);
  int offsets[5] = '{24, 34, 40, 46, 54};
  bit refused;
  zone_b.target = '{12, 24, 0, -24, -12};
  zone_c.kp_acq = 6;
  zone_c.acq_len = 180;
  zone_c.agc_tgt = 44;
  zone_c.scr_seed = 16'h5A5A;
  open_track(2.2);
  load_code_file("tests/cases/code_512.code", 0);

  foreach (offsets[i]) begin
    tb_sector sector = make_sector(zone_a, $sformatf("wgate_after_%0d", offsets[i]));
    sector.exact = 1;

    // Arm zone A for the sector and leave zone B in the shadow set
    fw.program_and_commit(zone_a);
    fw.program_zone(zone_b);
    place_sector(sector);
    wait_gate_count(i + 1, 40000);

    // Commit zone B after the rgate edge and activate it with a wgate edge
    fw.commit(refused);
    check(!refused, "commit of zone B after the rgate edge accepted");
    while (bus.cycle < sector.gate_cycle + offsets[i]) @(negedge clk);
    $display("tb_top:   wgate up %0d cycles after the rgate edge of %s", bus.cycle -
             sector.gate_cycle, sector.name);
    pulse_wgate(20);
    expect_active(zone_b, $sformatf("zone B active after the wgate edge at %0d", offsets[i]));
    wr_expect_faults(6'h1 << WFAULT_EARLY, "wgate with no write sector");
    repeat (WRITE_GATE_SPACING) @(negedge clk);
  end
  drain(40000);

  // A set that a wgate edge activates reaches the next read gate
  fw.program_and_commit(zone_c);
  pulse_wgate(20);
  expect_active(zone_c, "zone C active after a wgate edge with no read sector");
  wr_expect_faults(6'h1 << WFAULT_EARLY, "wgate with no write sector");
  send_sector(zone_c, "after_wgate_activation", 1);
  drain(40000);
endtask

// Count the s_axis beats taken since time zero
longint wr_beats_taken = 0;
always @(posedge clk)
  if (bus.rst_n === 1'b1 && bus.s_axis_tvalid === 1'b1 && bus.s_axis_tready === 1'b1)
    wr_beats_taken <= wr_beats_taken + 1;

// Zone with a rate-one block code of m bits from a codebook bank
function automatic wr_zone wr_zone_block(int m, int bank, bit size4k);
  wr_zone wz = size4k ? wr_zone_4k(2.2) : wr_zone_512(2.2);
  wz.zone.bc_en = 1;
  wz.zone.bc_bank = bank;
  wz.zone.bc_m = m;
  wz.zone.bc_n = m;
  wz.zone.coded = ((wz.zone.user_bits() + m - 1) / m) * m;

  // Keep the 4 KiB code out of the bank that the 512-byte zones name
  if (size4k) wz.zone.ebank = 1;
  return wz;
endfunction

// Load the zone's codebook into its bank, then load the code and arm the zone
task automatic wr_setup_block(wr_zone wz);
  load_codebook_file($sformatf("tests/cases/perm_m%0d.cb", wz.zone.bc_m), wz.zone.bc_bank);
  wr_setup(wz);
endtask

// Reset the core after the write path hung, then arm the zone again
task automatic wr_recover(wr_zone wz);
  $display("tb_top:   resetting to free the write path");
  hard_reset();
  open_track(2.2);
  wr_abort = 0;
  wr_setup(wz);
endtask

// Check that no write sector is in flight and that WDONE has counted the sectors written
task automatic wr_expect_idle(int written, string what);
  logic [31:0] data;
  apb.read(REG_WSTATUS, data);
  check_eq($sformatf("%s: WSTATUS idle", what), data, {16'(written), 16'h0});
endtask

// Send a packet and measure the cycles from its TLAST transfer to the rise of wphy_valid, or
// return -1 if wphy_valid is still low max_wait cycles after the TLAST transfer
task automatic wr_send_watch(wr_sector ws, int gap_percent, int max_wait, output int latency);
  longint rise = -1;
  fork
    wr_send(ws, gap_percent);
    begin
      int waited = 0;
      while (waited < max_wait && !wr_abort) begin
        @(negedge clk);
        #1;
        if (ws.tlast_cycle >= 0 && bus.cycle >= ws.tlast_cycle) begin
          if (bus.wphy_valid === 1'b1) begin
            rise = bus.cycle;
            break;
          end
          waited++;
        end
      end
    end
  join
  latency = (rise < 0) ? -1 : int'(rise - ws.tlast_cycle);
endtask

// Drain a block-coded sector while it is encoded, by an EARLY gate or by a flush that starts
// after beat `beat` plus `delay` cycles, then send and write a whole sector behind it
task automatic wr_drain_point(wr_zone wz, bit flush, int beat, int delay, ref int written,
                              output bit hung);
  string kind;
  string action;
  wr_sector drained;
  wr_sector next;
  longint base = wr_beats_taken;
  longint abort_cycle = -1;
  int latency;
  logic [31:0] data;
  hung = 0;

  // Set the names with if and else, because Verilator pads the shorter string of a ternary
  if (flush) begin
    kind   = "flush";
    action = "CTRL.FLUSH write";
  end else begin
    kind   = "early";
    action = "gate rise";
  end
  drained = wr_make(wz, $sformatf("%s_m%0d_b%0d_d%0d", kind, wz.zone.bc_m, beat, delay));
  next = wr_make(wz, $sformatf("after_%s_m%0d_b%0d_d%0d", kind, wz.zone.bc_m, beat, delay));

  // Abort the first sector at the chosen point
  fork
    wr_send(drained);
    begin
      while (wr_beats_taken - base < beat + 1 && !wr_abort) @(negedge clk);
      repeat (delay) @(negedge clk);
      if (flush) begin
        apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);
        abort_cycle = bus.cycle;
      end else begin
        wr_gate(drained, 2.2, 40);
        abort_cycle = drained.gate_rise_cycle;
      end
    end
  join
  if (wr_abort) begin
    hung = 1;
    return;
  end
  $display("tb_top:   %s: %s %0d cycles after the TLAST beat", drained.name, action,
           abort_cycle - drained.tlast_cycle);
  check(wr_sent_all(drained), $sformatf("%s: whole packet accepted", drained.name));

  // Check the drain at the ports. FLUSH is set once the flush has completed, some cycles after
  // the flush cycle, so the read waits for it.
  if (flush) begin
    repeat (16) @(negedge clk);
    apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, $sformatf(
                    "%s: FLUSH interrupt", drained.name), 32'h1 << `WP_IRQ_FLUSH);
    apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH);
    wr_expect_faults(6'h0, drained.name);
  end else begin
    if (abort_cycle <= drained.tlast_cycle)
      check(!drained.valid_first, $sformatf(
            "%s: wphy_valid low at a gate before the TLAST beat", drained.name));
    if (!drained.valid_first) begin
      check_eq($sformatf("%s: bits written after EARLY", drained.name), drained.seen_w.size(), 0);
      wr_check_irq_time(drained.gate_rise_cycle, $sformatf("%s EARLY", drained.name));
    end
    repeat (WRITE_GATE_SPACING) @(negedge clk);
    wr_expect_faults(6'h1 << (drained.valid_first ? WFAULT_DROP : WFAULT_EARLY), drained.name);
  end
  wr_expect_idle(written, $sformatf("%s drained", drained.name));

  // Send the next sector, time its prefill and write it
  wr_send_watch(next, 10, 5000, latency);
  if (wr_abort) begin
    hung = 1;
    return;
  end
  $display("tb_top:   %s: wphy_valid %0d cycles after the TLAST beat", next.name, latency);
  check(latency >= 0 && latency <= 1000, $sformatf(
        "%s: wphy_valid within 1000 cycles of the TLAST beat (%0d)", next.name, latency));
  if (latency < 0) begin
    apb.read(REG_WSTATUS, data);
    $display("tb_top:     %s: wphy_valid still low 5000 cycles after the TLAST beat, WSTATUS 0x%08h",
             next.name, data);
    hung = 1;
    return;
  end
  wr_gate(next, 2.2);
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  wr_compare(next);
  wr_check_syndrome(next);
  wr_expect_faults(6'h0, next.name);
  written++;
  wr_expect_idle(written, next.name);
endtask

// Drain points of one BC_M value, each a beat to start from and the cycles after it. The first
// lands in mid-packet or next to the TLAST beat and the other two after it, moved along the window
// as BC_M changes. A gate rises 2 cycles after its start, and a CTRL write takes effect 3 cycles
// after its start.
function automatic void wr_drain_points(bit flush, int index, ref int beats[$], ref int delays[$]);
  int early_beats[5] = '{4, 24, 44, 60, 61};
  int flush_beats[5] = '{8, 32, 56, 59, 61};
  if (flush) begin
    beats  = '{flush_beats[index], 63, 63};
    delays = '{0, index, (index + 3 > 7) ? 7 : index + 3};
  end else begin
    beats  = '{early_beats[index], 63, 63};
    delays = '{0, 3 * index, (3 * index + 1 > 13) ? 13 : 3 * index + 1};
  end
endfunction

// Sweep drains of block-coded 512-byte sectors over BC_M from 4 to 8
task automatic wr_drain_sweep(bit flush);
  int points = 0;
  int hangs = 0;
  int written = 0;
  for (int index = 0; index < 5; index++) begin
    wr_zone wz = wr_zone_block(4 + index, index % 2, 0);
    int beats[$];
    int delays[$];
    bit hung;
    wr_setup_block(wz);
    wr_drain_points(flush, index, beats, delays);
    foreach (beats[p]) begin
      wr_drain_point(wz, flush, beats[p], delays[p], written, hung);
      points++;
      if (hung) begin
        hangs++;
        wr_recover(wz);
        written = 0;
      end
    end
  end
  $display("tb_top:   %0d of %0d drain points left the write path hung", hangs, points);
  check_eq("drain points with a hung write path", hangs, 0);
endtask

// EARLY gates while a block-coded sector is encoded, in mid-packet and up to 15 cycles after
task automatic test_write_early_while_encoding();
  wr_drain_sweep(0);
endtask

// Flushes while a block-coded sector is encoded, in mid-packet and up to 10 cycles after
task automatic test_write_flush_while_encoding();
  wr_drain_sweep(1);
endtask

// Short packets with a rate-one block code. The zero beats that complete the sector must not
// delay wphy_valid past its bound after the TLAST beat.
task automatic test_write_short_packet_prefill();
  int sizes[$] = '{1, 1, 2, 3, 4, 5};
  int lengths[$] = '{1, 32, 1, 17, 9, 1};
  int written = 0;
  foreach (sizes[p]) begin
    bit size4k = sizes[p] > 4;
    int bound = size4k ? 4000 : 1000;
    wr_zone wz = wr_zone_block(sizes[p], p % 2, size4k);
    wr_sector ws;
    int latency;
    wr_setup_block(wz);
    ws = wr_make(wz, $sformatf("short_%0d_m%0d_%0d", size4k ? 4096 : 512, sizes[p], lengths[p]));
    ws.tlast_beat = lengths[p] - 1;
    wr_expect(ws);

    // Send the short packet with no gate waiting
    wr_send_watch(ws, 0, size4k ? 20000 : 6000, latency);
    $display("tb_top:   %s: wphy_valid %0d cycles after the TLAST beat", ws.name, latency);
    check(latency >= 0 && latency <= bound, $sformatf(
          "%s: wphy_valid within %0d cycles of the TLAST beat (%0d)", ws.name, bound, latency));
    wr_check_irq_time(ws.tlast_cycle, $sformatf("%s SHORT", ws.name));
    if (latency < 0 || wr_abort) begin
      wr_recover(wz);
      written = 0;
      continue;
    end

    // Write it and compare with the model, the missing beats taken as zero
    wr_gate(ws, 2.2);
    repeat (WRITE_GATE_SPACING) @(negedge clk);
    wr_compare(ws);
    wr_check_syndrome(ws);
    wr_expect_faults(6'h1 << WFAULT_SHORT, ws.name);
    written++;
    wr_expect_idle(written, ws.name);
  end
endtask

// OPEN of the edge bank of a read sector, after a COMMIT in the cycle of its rgate edge and a
// wgate edge in the next cycle have made another zone active, is refused
task automatic open_after_gate_commit(tb_zone zone_a, tb_zone zone_b, tb_code code,
                                      int open_after);
  tb_sector sector = make_sector(zone_a, $sformatf("open_after_%0d", open_after));
  logic [31:0] unused;
  logic [31:0] entries[$];
  logic [31:0] format;
  longint commit_cycle;
  bit refused;
  bit done;
  sector.exact = 1;

  // Make zone A active with nothing armed, and leave zone B in the shadow set
  fw.program_and_commit(zone_a);
  pulse_wgate(20);
  wr_expect_faults(6'h1 << WFAULT_EARLY, "wgate that makes zone A active");
  repeat (WRITE_GATE_SPACING) @(negedge clk);
  fw.program_zone(zone_b);
  place_sector(sector);

  // Put the COMMIT's setup phase in the cycle of the rgate edge and raise wgate in the next
  while (!(formatter.current == null && formatter.schedule.size() > 0 &&
           formatter.schedule[0] == sector && formatter.track_cycle >= sector.rise_cycle))
    @(negedge clk);
  commit_cycle = bus.cycle;
  fork
    apb.access(1'b1, REG_CMD, fw.cmd_word(OP_COMMIT), unused, refused, done, 1);
    begin
      @(negedge clk);
      bus.wgate <= 1'b1;
    end
  join
  check_eq($sformatf("%s: COMMIT setup in the cycle of the rgate edge", sector.name),
           commit_cycle, sector.gate_cycle);
  check(done && !refused, $sformatf("%s: COMMIT in the cycle of the rgate edge accepted",
                                    sector.name));

  // Send OPEN with its setup phase the given number of cycles after the edge
  repeat (open_after - 2) @(negedge clk);
  $display("tb_top:   %s: OPEN of edge bank %0d %0d cycles after the rgate edge", sector.name,
           zone_a.ebank, open_after);
  apb.access(1'b1, REG_CMD, fw.cmd_word(OP_OPEN, TABLE_EDGE, zone_a.ebank), unused, refused, done,
             1);
  check(done && refused, $sformatf("%s: OPEN of the bank of the sector in flight refused",
                                   sector.name));

  // Refill and close the bank if it was opened, so that the rest of the test can go on
  if (done && !refused) begin
    code.entries(entries);
    foreach (entries[i]) apb.write(WIN_EDGE + 16'(4 * i), entries[i]);
    apb.write(REG_EDGE_PARAM, code.param());
    fw.expect_command(OP_CLOSE, TABLE_EDGE, zone_a.ebank, 0, "close of the bank opened in error");
  end
  repeat (16) @(negedge clk);
  bus.wgate <= 1'b0;

  // Show that the wgate edge made zone B active
  apb.read(REG_Z_FORMAT + ACTIVE_OFFSET, format);
  check_eq($sformatf("%s: zone B active after the wgate edge", sector.name), format,
           zone_b.word(REG_Z_FORMAT));
  wr_expect_faults(6'h1 << WFAULT_EARLY, "wgate after the rgate edge");
  repeat (WRITE_GATE_SPACING) @(negedge clk);
endtask

task automatic test_open_after_gate_commit();
  tb_zone zone_a = default_zone(2.2);
  tb_zone zone_b = default_zone(2.2);
  tb_code code = new();
  zone_b.ebank = 1;
  void'(code.load("tests/cases/code_512.code"));
  open_track(2.2);
  load_code_file("tests/cases/code_512.code", 0);
  load_code_file("tests/cases/code_512.code", 1);
  for (int after = 2; after <= 4; after++) open_after_gate_commit(zone_a, zone_b, code, after);
  drain(40000);
endtask

// Run one write-path test by name
task automatic dispatch_write(string name, output bit known);
  known = 1;
  wr_abort = 0;
  case (name)
    "write_encode_512": test_write_encode_512();
    "write_gate_pull": test_write_gate_pull();
    "write_readback_4k": test_write_readback_4k();
    "write_readback_512": test_write_readback_512();
    "write_eepr4_0g9": test_write_eepr4_0g9();
    "write_mtr": test_write_mtr();
    "write_back_to_back": test_write_back_to_back();
    "write_zone_change": test_write_zone_change();
    "write_fault_early": test_write_fault_early();
    "write_full_rate": test_write_full_rate();
    "write_fault_drop": test_write_fault_drop();
    "write_flush_mid_packet": test_write_flush_mid_packet();
    "write_wrong_length": test_write_wrong_length();
    "write_reset_traffic": test_write_reset_traffic();
    "write_then_read": test_write_then_read();
    "write_encode_time": test_write_encode_time();
    "write_reset_gate": test_write_reset_gate();
    "write_edge_list_short": test_write_edge_list_short();
    "zone_commit_wgate": test_zone_commit_wgate();
    "write_early_while_encoding": test_write_early_while_encoding();
    "write_flush_while_encoding": test_write_flush_while_encoding();
    "write_short_packet_prefill": test_write_short_packet_prefill();
    "open_after_gate_commit": test_open_after_gate_commit();
    default: known = 0;
  endcase
endtask

// Write-path tests of the CI, default and long selections
function automatic void write_selection(ref string ci_set[$], ref string all_set[$],
                                        ref string long_set[$]);
  ci_set.push_back("write_encode_time");
  ci_set.push_back("write_fault_drop");
  ci_set.push_back("write_early_while_encoding");
  ci_set.push_back("write_flush_while_encoding");
  ci_set.push_back("write_short_packet_prefill");
  all_set.push_back("write_encode_512");
  all_set.push_back("write_gate_pull");
  all_set.push_back("write_readback_512");
  all_set.push_back("write_eepr4_0g9");
  all_set.push_back("write_mtr");
  all_set.push_back("write_zone_change");
  all_set.push_back("write_fault_early");
  all_set.push_back("write_flush_mid_packet");
  all_set.push_back("write_wrong_length");
  all_set.push_back("write_reset_traffic");
  all_set.push_back("write_reset_gate");
  all_set.push_back("write_edge_list_short");
  all_set.push_back("write_then_read");
  all_set.push_back("zone_commit_wgate");
  all_set.push_back("open_after_gate_commit");
  long_set.push_back("write_readback_4k");
  long_set.push_back("write_back_to_back");
  long_set.push_back("write_full_rate");
endfunction
