// Register and table tests

// Reset values of the register map
task automatic test_apb_reset();
  tb_zone reset_zone = new();
  logic [15:0] list[$];
  logic [31:0] header_word;
  logic [31:0] expected[$] = '{
      REG_ID,
      REG_CTRL,
      REG_CMD,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_Z_FORMAT,
      REG_Z_DET,
      REG_Z_COND,
      REG_Z_SYNC,
      REG_Z_START,
      ACTIVE_OFFSET,
      RETRY_OFFSET,
      REG_METRICS,
      WIN_EDGE,
      WIN_CODEBOOK,
      WIN_BRANCH,
      REG_EDGE_PARAM,
      32'h5750_0100,
      fw.cmd_word(OP_OPEN, TABLE_BRANCH, 1),
      32'h1 << (STATUS_OPEN_LSB + 2 * TABLE_CODEBOOK + 1),
      32'h1 << STATUS_LOAD_ERR,
      32'h1 << `WP_IRQ_TBLERR,
      32'h8005_0007
  };
  reset_zone.offsets(list);

  // Compare the bench register map with the firmware header
  foreach (expected[i]) begin
    header_word = tb_header_value(i);
    check_eq($sformatf("register header value %0d", i), header_word, expected[i]);
  end
  header_word = tb_header_value(expected.size());
  check_eq("register header ends", header_word, 32'hFFFF_FFFF);

  // Identify and check control registers
  apb.expect_read(REG_ID, 32'h5750_0100, "ID");
  apb.expect_read(REG_CTRL, 32'h0, "CTRL reset value");
  apb.expect_read(REG_STATUS, 32'h0, "STATUS reset value");
  apb.expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS reset value");
  apb.expect_read(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset value");
  check_eq("irq low after reset", bus.irq, 1'b0);
  check_eq("m_axis_tvalid low after reset", bus.m_axis_tvalid, 1'b0);

  // Check the zone sets against the register map
  foreach (list[i]) begin
    apb.expect_read(list[i], reset_value(list[i]), "shadow reset value");
    apb.expect_read(list[i] + ACTIVE_OFFSET, reset_value(list[i]), "active reset value");
  end
  for (int c = 0; c < 8; c++) begin
    apb.expect_read(REG_Z_DDNP0 + RETRY_OFFSET + 16'(4 * c), reset_value(REG_Z_DDNP0 + 16'(4 * c)),
                    "retry reset value");
  end
  apb.expect_read(REG_Z_DET + RETRY_OFFSET, reset_value(REG_Z_DET), "retry reset value");

  // Check the metrics are clear
  for (int m = 0; m < 16; m++)
    apb.expect_read(REG_METRICS + 16'(4 * m), 32'h0, "metric after reset");
endtask

// Shadow writes, commit and activation at the gate edge
task automatic test_apb_shadow_commit();
  tb_zone zone_a = default_zone();
  tb_zone zone_b = default_zone();
  tb_zone active_b;
  bit refused;

  zone_b.nb = 96;
  zone_b.mb = 8;
  zone_b.size4k = 1;
  zone_b.coded = 32768;
  zone_b.pmem = 48;
  zone_b.lead = 2600;
  zone_b.sync_pri = 16'h1E5B;

  // Write the shadow set and read it back
  $display("tb_top:   writing zone A to the shadow set");
  fw.program_zone(zone_a);
  expect_shadow(zone_a, "shadow readback");
  expect_active_reset("active set before commit");
  apb.expect_read(REG_STATUS, 32'h0, "STATUS not armed before commit", 32'h1);

  // Arm and hold off activation until a gate edge
  fw.commit(refused);
  check(!refused, "commit of zone A accepted");
  apb.expect_read(REG_STATUS, 32'h1, "STATUS armed after commit", 32'h1);
  repeat (100) @(negedge clk);
  expect_active_reset("active set unchanged without a gate edge");

  // Activate on the read gate edge
  $display("tb_top:   raising a read gate to activate zone A");
  send_empty_gate(zone_a, "activate_a", 400);
  wait_gate_count(1, 1000);
  repeat (4) @(negedge clk);
  apb.expect_read(REG_STATUS, 32'h0, "STATUS not armed after the edge", 32'h1);
  expect_active(zone_a, "active set after the edge");

  // Leave the active set alone when nothing is armed
  $display("tb_top:   writing zone B without commit");
  fw.program_zone(zone_b);
  send_empty_gate(zone_a, "keep_a", 400);
  wait_gate_count(2, 4000);
  repeat (4) @(negedge clk);
  expect_active(zone_a, "active set kept without commit");
  expect_shadow(zone_b, "shadow holds zone B");

  // Arm zone B and activate it on the next edge
  fw.commit(refused);
  check(!refused, "commit of zone B accepted");
  send_empty_gate(zone_b, "activate_b", 400);
  wait_gate_count(3, 4000);
  repeat (4) @(negedge clk);
  expect_active(zone_b, "active set after the second edge");

  // Write the retry set and check it is separate
  active_b = zone_b.copy();
  zone_b.pmem = 64;
  zone_b.gbud = 2;
  zone_b.ddnp_bias[3] = -5;
  fw.program_retry(zone_b);
  for (int c = 0; c < 8; c++) begin
    apb.expect_read(REG_Z_DDNP0 + RETRY_OFFSET + 16'(4 * c), zone_b.word(REG_Z_DDNP0 + 16'(4 * c)),
                    "retry set readback");
  end
  apb.expect_read(REG_Z_DET + RETRY_OFFSET, zone_b.word(REG_Z_DET), "retry set readback");
  expect_active(active_b, "active set untouched by the retry set");
  drain(20000);
endtask

// Every PSLVERR case of the register map
task automatic test_apb_errors();
  tb_code code = new();
  logic [31:0] entries[$];
  logic [31:0] data;
  tb_zone zone = default_zone();
  bit refused;
  void'(code.load("tests/cases/code_512.code"));
  code.entries(entries);

  // Refuse retry and release with nothing held
  fw.expect_command(OP_RETRY, 0, 0, 1, "retry with no held sector");
  fw.expect_command(OP_RELEASE, 0, 0, 1, "release with no held sector");
  apb.expect_read(REG_STATUS, 32'h0, "STATUS clear after refused commands");

  // Refuse table writes with no bank open
  apb.expect_write_error(WIN_EDGE, entries[0], "edge window with no bank open");
  apb.expect_write_error(WIN_CODEBOOK, 32'h0, "codebook window with no bank open");
  apb.expect_write_error(WIN_BRANCH, 32'hFFFF_FFFF, "branch window with no bank open");
  apb.expect_write_error(REG_EDGE_PARAM, code.param(), "edge parameters with no bank open");
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 0, 1, "close of a bank that is not open");

  // Open one bank, then refuse its sibling and a commit naming it
  fw.expect_command(OP_OPEN, TABLE_EDGE, 1, 0, "open of an idle edge bank after reset");
  apb.expect_read(REG_STATUS, 32'h1 << (STATUS_OPEN_LSB + 1), "STATUS shows edge bank 1 open",
                  32'h3F << STATUS_OPEN_LSB);
  fw.expect_command(OP_OPEN, TABLE_EDGE, 0, 1, "open while the other edge bank is open");
  fw.expect_command(OP_OPEN, TABLE_EDGE, 1, 0, "open of an already open bank");
  zone.ebank = 1;
  fw.program_zone(zone);
  fw.expect_command(OP_COMMIT, 0, 0, 1, "commit naming an open edge bank");
  apb.expect_read(REG_STATUS, 32'h0, "refused commit left nothing armed", 32'h1);

  // Mark a load error with an out-of-order entry
  apb.write(WIN_EDGE, entries[0]);
  apb.write(WIN_EDGE + 8, entries[2]);
  apb.expect_read(REG_STATUS, 32'h1 << STATUS_LOAD_ERR, "load error after an out-of-order write",
                  32'h1 << STATUS_LOAD_ERR);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_TBLERR, "TBLERR interrupt",
                  32'h1 << `WP_IRQ_TBLERR);
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 1, 1, "close of a bank with a load error");

  // Raise irq one cycle after enabling the pending cause
  check_eq("irq low while TBLERR is masked", bus.irq, 1'b0);
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_TBLERR);
  @(negedge clk);
  check_eq("irq high once TBLERR is enabled", bus.irq, 1'b1);

  // Reopen to clear the error, then refuse a list without a final layer end
  fw.expect_command(OP_OPEN, TABLE_EDGE, 1, 0, "reopen clears the load error");
  apb.expect_read(REG_STATUS, 32'h0, "load error cleared by reopen", 32'h1 << STATUS_LOAD_ERR);
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 1, 1, "close of an edge list with no entry");
  for (int i = 0; i < entries.size() - 1; i++) apb.write(WIN_EDGE + 16'(4 * i), entries[i]);
  apb.write(REG_EDGE_PARAM, code.param());
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 1, 1,
                    "close of a list whose last entry has no layer end");

  // Finish the list and close it
  apb.write(WIN_EDGE + 16'(4 * (entries.size() - 1)), entries[entries.size()-1]);
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 1, 0, "close of a complete list");
  bank_code[1] = wp_dpi_code_open(code.path);
  apb.expect_read(REG_STATUS, 32'h0, "no bank open after close", 32'h3F << STATUS_OPEN_LSB);
  apb.expect_write_error(WIN_EDGE, entries[0], "edge window after close");

  // Mark a layer of 65 edges
  fw.expect_command(OP_OPEN, TABLE_EDGE, 0, 0, "open for an oversized layer");
  for (int i = 0; i < 65; i++) begin
    data = 0;
    data[`WP_TEDGE_COL_LSB+:7] = 7'(i % 16);
    data[`WP_TEDGE_END_BIT] = (i == 64);
    apb.write(WIN_EDGE + 16'(4 * i), data);
  end
  apb.expect_read(REG_STATUS, 32'h1 << STATUS_LOAD_ERR, "load error for a layer of 65 edges",
                  32'h1 << STATUS_LOAD_ERR);
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 0, 1, "close after an oversized layer");

  // Mark a ninth layer
  fw.expect_command(OP_OPEN, TABLE_EDGE, 0, 0, "reopen for nine layers");
  apb.expect_read(REG_STATUS, 32'h0, "reopen cleared the load error", 32'h1 << STATUS_LOAD_ERR);
  for (int i = 0; i < 9; i++) begin
    data = 0;
    data[`WP_TEDGE_COL_LSB+:7] = 7'(i);
    data[`WP_TEDGE_END_BIT] = 1'b1;
    apb.write(WIN_EDGE + 16'(4 * i), data);
  end
  apb.expect_read(REG_STATUS, 32'h1 << STATUS_LOAD_ERR, "load error for nine layers",
                  32'h1 << STATUS_LOAD_ERR);
  fw.expect_command(OP_CLOSE, TABLE_EDGE, 0, 1, "close after nine layers");

  // Leave bank 0 loaded with the real code
  load_code(code, 0, refused);
  check(!refused, "load of edge bank 0 after the errors");

  // Mark a duplicate codeword, then load a clean codebook
  fw.expect_command(OP_OPEN, TABLE_CODEBOOK, 1, 0, "open of codebook bank 1");
  apb.write(WIN_CODEBOOK + 0, 32'h0000_0155);
  apb.write(WIN_CODEBOOK + 4, 32'h0000_0155);
  apb.expect_read(REG_STATUS, 32'h1 << STATUS_LOAD_ERR, "load error for a duplicate codeword",
                  32'h1 << STATUS_LOAD_ERR);
  fw.expect_command(OP_CLOSE, TABLE_CODEBOOK, 1, 1, "close of a codebook with a duplicate");
  fw.expect_command(OP_OPEN, TABLE_CODEBOOK, 1, 0, "reopen of codebook bank 1");
  apb.write(WIN_CODEBOOK + 0, 32'h0000_0155);
  apb.write(WIN_CODEBOOK + 4, 32'h0000_02AA);
  apb.expect_read(REG_STATUS, 32'h0, "reopen cleared the codebook valid flags",
                  32'h1 << STATUS_LOAD_ERR);

  // Refuse a commit that names the open codebook bank only when it is enabled
  zone.ebank   = 0;
  zone.bc_bank = 1;
  zone.bc_en   = 0;
  fw.program_zone(zone);
  fw.expect_command(OP_COMMIT, 0, 0, 0, "commit naming a disabled open codebook bank");
  zone.bc_en = 1;
  zone.bc_m  = 8;
  zone.bc_n  = 10;
  fw.program_zone(zone);
  fw.expect_command(OP_COMMIT, 0, 0, 1, "commit naming an enabled open codebook bank");
  fw.expect_command(OP_CLOSE, TABLE_CODEBOOK, 1, 0, "close of a clean codebook");

  // Clear the interrupt by writing one
  apb.write(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_TBLERR);
  apb.expect_read(REG_IRQ_STATUS, 32'h0, "TBLERR cleared by write one", 32'h1 << `WP_IRQ_TBLERR);
  @(negedge clk);
  check_eq("irq low after the cause is cleared", bus.irq, 1'b0);

  // Check the register-map access errors
  register_map_errors();
endtask

// Bank loads against traffic
task automatic test_apb_bank_in_use();
  tb_code code = new();
  tb_zone zone_a = default_zone();
  tb_zone zone_b = default_zone();
  bit refused;
  int first;
  void'(code.load("tests/cases/code_512.code"));
  zone_b.ebank = 1;

  // Load both banks while nothing uses them
  load_code(code, 0, refused);
  check(!refused, "load of edge bank 0 after reset");
  load_code(code, 1, refused);
  check(!refused, "load of edge bank 1 after reset");

  // Refuse the armed zone's bank
  fw.program_and_commit(zone_a);
  fw.expect_command(OP_OPEN, TABLE_EDGE, 0, 1, "open of the armed zone's bank");
  load_code(code, 1, refused);
  check(!refused, "load of the other bank while zone A is armed");

  // Load the idle bank while traffic runs on the other
  $display("tb_top:   loading edge bank 1 under traffic on bank 0");
  first = formatter.gate_count;
  for (int i = 0; i < 6; i++) send_sector(zone_a, $sformatf("traffic_%0d", i));
  wait_gate_count(first + 2, 40000);
  fw.expect_command(OP_OPEN, TABLE_EDGE, 0, 1, "open of the active zone's bank");
  load_code(code, 1, refused);
  check(!refused, "load of edge bank 1 under traffic");
  fw.expect_command(OP_OPEN, TABLE_CODEBOOK, 0, 0,
                    "open of a codebook bank the zone leaves disabled");
  fw.expect_command(OP_OPEN, TABLE_CODEBOOK, 0, 0, "reopen of the same codebook bank");
  apb.write(WIN_CODEBOOK, 32'h0000_0001);
  fw.expect_command(OP_CLOSE, TABLE_CODEBOOK, 0, 0, "close of that codebook bank");

  // Arm zone B, then refuse a load of its bank
  fw.program_and_commit(zone_b);
  fw.expect_command(OP_OPEN, TABLE_EDGE, 1, 1, "open of the newly armed zone's bank");
  drain(200000);

  // Hold a zone B sector in flight with TREADY low, then move to zone A
  $display("tb_top:   holding a zone B sector in flight");
  sink.stall_from = 0;
  sink.stall_until = 64'h7FFF_FFFF_FFFF_FFFF;
  first = formatter.gate_count;
  send_sector(zone_b, "held_in_flight");
  wait_gate_count(first + 1, 40000);
  fw.program_and_commit(zone_a);
  send_sector(zone_a, "after_move");
  wait_gate_count(first + 2, 40000);
  repeat (16) @(negedge clk);
  apb.expect_read(REG_STATUS, 32'h1 << STATUS_BUSY, "STATUS busy with sectors in flight",
                  32'h1 << STATUS_BUSY);
  apb.expect_read(REG_Z_FORMAT + ACTIVE_OFFSET, zone_a.word(REG_Z_FORMAT), "zone A active again");
  fw.expect_command(OP_OPEN, TABLE_EDGE, 1, 1, "open of a bank that only a sector in flight uses");

  // Let the sectors leave and open the bank
  sink.stall_from = -1;
  drain(200000);
  apb.expect_read(REG_STATUS, 32'h0, "STATUS idle after the drain", 32'h1 << STATUS_BUSY);
  load_code(code, 1, refused);
  check(!refused, "load of edge bank 1 once its sector has left");
endtask

// Accesses during reset and in the first cycle after it
task automatic test_apb_reset_edges();
  logic [31:0] data;
  bit error;
  bit done;
  bit ready_seen;

  // Change a shadow register, then reset
  apb.write(REG_Z_CODED, 32'h0000_1234);
  apb.expect_read(REG_Z_CODED, 32'h0000_1234, "shadow write before reset");
  @(negedge clk);
  bus.rst_n <= 1'b0;

  // Access during reset completes with an error and no effect
  $display("tb_top:   writing during reset");
  apb.access(1'b1, REG_Z_CODED, 32'h0000_4321, data, error, done);
  check(done, "access during reset completes");
  check(error, "access during reset ends with PSLVERR");
  apb.access(1'b0, REG_ID, 32'h0, data, error, done);
  check(done && error, "read during reset ends with PSLVERR");
  check_eq("m_axis_tvalid low in reset", bus.m_axis_tvalid, 1'b0);
  check_eq("irq low in reset", bus.irq, 1'b0);
  check_eq("s_axis_tready low in reset", bus.s_axis_tready, 1'b0);
  check_eq("wphy_valid low in reset", bus.wphy_valid, 1'b0);
  repeat (4) @(negedge clk);

  // Start the setup phase in the cycle reset ends
  $display("tb_top:   writing in the first cycle after reset");
  bus.rst_n <= 1'b1;
  apb.access(1'b1, REG_Z_CODED, 32'h0000_0ABC, data, error, done, 1);
  check(done && !error, "write in the first cycle after reset accepted");
  apb.expect_read(REG_Z_CODED, 32'h0000_0ABC, "write in the first cycle after reset landed");

  // Read in the first cycle after a second reset
  @(negedge clk);
  bus.rst_n <= 1'b0;
  repeat (4) @(negedge clk);
  bus.rst_n <= 1'b1;
  apb.access(1'b0, REG_ID, 32'h0, data, error, done, 1);
  check(done && !error, "read in the first cycle after reset accepted");
  check_eq("ID in the first cycle after reset", data, 32'h5750_0100);
  apb.expect_read(REG_Z_CODED, reset_value(REG_Z_CODED), "reset restored the shadow register");

  // Start a transfer in reset and finish it after reset
  $display("tb_top:   setup phase in reset, access phase after it");
  @(negedge clk);
  bus.rst_n <= 1'b0;
  repeat (3) @(negedge clk);
  bus.psel <= 1'b1;
  bus.penable <= 1'b0;
  bus.pwrite <= 1'b1;
  bus.paddr <= REG_Z_LEAD;
  bus.pwdata <= 32'h0000_0777;
  bus.pstrb <= 4'hF;
  @(negedge clk);
  bus.rst_n   <= 1'b1;
  bus.penable <= 1'b1;
  #1;
  ready_seen = (bus.pready === 1'b1) && (bus.pslverr === 1'b1);
  @(negedge clk);
  apb.idle();
  check(ready_seen, "access phase whose setup fell in reset ends with PSLVERR");
  apb.expect_read(REG_Z_LEAD, reset_value(REG_Z_LEAD), "that transfer had no effect");
endtask

// Interrupt line across resets
localparam int IRQ_AFTER_RESET = 24;
localparam int IRQ_FLUSH_READS = 16;

// Expect irq at one level in each of a number of cycles. Each sample is taken just after a falling
// edge, once the inputs driven there have settled, and the caller stands at a falling edge.
task automatic irq_expect_cycles(int cycles, logic level, string what);
  for (int i = 0; i < cycles; i++) begin
    #1;
    check_eq($sformatf("%s, cycle %0d", what, i), bus.irq, level);
    @(negedge clk);
  end
endtask

// Run one transfer from this falling edge and sample irq in its access phase and as it returns
task automatic irq_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output bit error, output logic during,
                          output logic after);
  bit done;
  fork
    apb.access(write, addr, wdata, rdata, error, done, 1);
    begin
      @(negedge clk);
      #1;
      during = bus.irq;
    end
  join
  after = bus.irq;
  if (!done) error = 1'b1;
endtask

// Write a register and expect irq to change exactly one cycle after the write takes effect, which
// is the edge that ends the setup phase
task automatic irq_write_latency(logic [15:0] addr, logic [31:0] data, logic old_level,
                                 logic new_level, string what);
  logic [31:0] unused;
  bit error;
  logic during;
  logic after;
  irq_access(1'b1, addr, data, unused, error, during, after);
  check(!error, {what, ": write accepted"});
  check_eq({what, ": irq in the access phase"}, during, old_level);
  check_eq({what, ": irq once the access phase has ended"}, after, new_level);
endtask

// Open edge bank 1 and mark a load error with an entry written out of order. This overwrites the
// bank, so a later test must load it again.
task automatic irq_raise_tblerr(bit enabled, string what);
  logic [31:0] entry = 0;
  entry[`WP_TEDGE_END_BIT] = 1'b1;
  $display("tb_top:   %s", what);
  fw.expect_command(OP_OPEN, TABLE_EDGE, 1, 0, {what, ": OPEN of edge bank 1"});
  bank_code[1] = -1;
  apb.write(WIN_EDGE, entry);
  apb.expect_read(REG_STATUS, 32'h0, {what, ": no load error after entry 0"},
                  32'h1 << STATUS_LOAD_ERR);
  check_eq({what, ": irq low before the error"}, bus.irq, 1'b0);
  irq_write_latency(WIN_EDGE + 16'd8, entry, 1'b0, enabled, {what, ": entry 2 after entry 0"});
  apb.expect_read(REG_STATUS, 32'h1 << STATUS_LOAD_ERR, {what, ": load error"},
                  32'h1 << STATUS_LOAD_ERR);
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_TBLERR, {what, ": IRQ_STATUS holds TBLERR"});
endtask

// Flush with nothing in flight and read IRQ_STATUS until FLUSH is set. The level of irq in the
// access phase of each read must equal the enabled causes that the read returns.
task automatic irq_raise_flush(logic [31:0] enable, string what);
  logic [31:0] data = 0;
  bit error;
  logic during;
  logic after;
  int reads = 0;
  $display("tb_top:   %s", what);
  apb.write(REG_CTRL, 32'h1 << CTRL_FLUSH);
  while (reads < IRQ_FLUSH_READS && !data[`WP_IRQ_FLUSH]) begin
    irq_access(1'b0, REG_IRQ_STATUS, 32'h0, data, error, during, after);
    check(!error, {what, ": IRQ_STATUS read accepted"});
    check_eq($sformatf("%s: irq in the access phase of read %0d (0x%02h read)", what, reads,
                       data[7:0]), during, |(data & enable));
    reads++;
  end
  check_eq($sformatf("%s: IRQ_STATUS holds FLUSH within %0d reads", what, IRQ_FLUSH_READS), data,
           32'h1 << `WP_IRQ_FLUSH);
endtask

// Hold rst_n low for a number of cycles from this falling edge, with irq low in each of them and in
// the cycles after
task automatic irq_reset(int cycles, string what);
  $display("tb_top:   %s", what);
  bus.rst_n <= 1'b0;
  edge_restart_models();
  irq_expect_cycles(cycles, 1'b0, {what, ": irq in reset"});
  reset_cycle = bus.cycle + 1;
  bus.rst_n <= 1'b1;
  irq_expect_cycles(IRQ_AFTER_RESET, 1'b0, {what, ": irq after reset"});
endtask

// Read back the registers that reset clears
task automatic irq_expect_cleared(string what);
  apb.expect_read(REG_IRQ_STATUS, 32'h0, {what, ": IRQ_STATUS cleared"});
  apb.expect_read(REG_IRQ_ENABLE, 32'h0, {what, ": IRQ_ENABLE cleared"});
  apb.expect_read(REG_STATUS, 32'h0, {what, ": no bank open and no load error"});
endtask

// Enable a pending cause, then reset with irq high
task automatic irq_reset_pending(logic [31:0] cause, int cycles, string what);
  irq_write_latency(REG_IRQ_ENABLE, cause, 1'b0, 1'b1, {what, ": cause enabled"});
  irq_expect_cycles(4, 1'b1, {what, ": irq with the cause enabled"});
  irq_reset(cycles, what);
  irq_expect_cleared(what);
endtask

// Start an IRQ_ENABLE write at this falling edge and reset from its access phase on
task automatic irq_reset_in_access(logic [31:0] enable, int cycles, string what);
  logic [31:0] unused;
  bit error;
  bit done;
  fork
    apb.access(1'b1, REG_IRQ_ENABLE, enable, unused, error, done, 1);
    begin
      @(negedge clk);
      irq_reset(cycles, what);
    end
  join
  check(done && error, {what, ": IRQ_ENABLE write ends with PSLVERR"});
  irq_expect_cleared(what);
endtask

// Interrupt line across resets taken while irq is high
task automatic test_apb_irq_reset();
  logic [31:0] tblerr = 32'h1 << `WP_IRQ_TBLERR;
  logic [31:0] flush = 32'h1 << `WP_IRQ_FLUSH;
  apb.expect_read(REG_IRQ_STATUS, 32'h0, "no cause pending at the start");

  // Reset for eight cycles with TBLERR enabled and pending
  irq_raise_tblerr(1'b0, "raising TBLERR while masked");
  irq_reset_pending(tblerr, 8, "eight-cycle reset with TBLERR pending");

  // Pulse reset for one cycle with FLUSH enabled and pending
  irq_raise_flush(32'h0, "raising FLUSH while masked");
  irq_reset_pending(flush, 1, "one-cycle reset with FLUSH pending");

  // Swap the causes between the two reset lengths
  irq_raise_flush(32'h0, "raising FLUSH while masked");
  irq_reset_pending(flush, 3, "three-cycle reset with FLUSH pending");
  irq_raise_tblerr(1'b0, "raising TBLERR while masked");
  irq_reset_pending(tblerr, 1, "one-cycle reset with TBLERR pending");

  // Enable both causes with neither raised
  $display("tb_top:   enabling TBLERR and FLUSH with neither raised");
  apb.write(REG_IRQ_ENABLE, tblerr | flush);
  irq_expect_cycles(32, 1'b0, "irq with both causes enabled and none raised");
  apb.expect_read(REG_IRQ_STATUS, 32'h0, "no cause pending after the enable");

  // Raise each cause again while it is enabled
  irq_raise_tblerr(1'b1, "raising TBLERR while enabled");
  irq_write_latency(REG_IRQ_STATUS, tblerr, 1'b1, 1'b0, "TBLERR cleared by writing one");
  irq_raise_flush(tblerr | flush, "raising FLUSH while enabled");
  irq_expect_cycles(4, 1'b1, "irq with FLUSH pending and enabled");

  // Reset from the access phase of an IRQ_ENABLE write that would raise irq
  irq_write_latency(REG_IRQ_ENABLE, 32'h0, 1'b1, 1'b0, "both causes masked");
  irq_reset_in_access(tblerr | flush, 4, "four-cycle reset from the access phase of IRQ_ENABLE");
  irq_raise_flush(32'h0, "raising FLUSH while masked");
  irq_reset_in_access(flush, 1, "one-cycle reset in the access phase of IRQ_ENABLE");
  irq_expect_cycles(16, 1'b0, "irq at the end of the test");
endtask

// Access errors of the register map
task automatic register_map_errors();
  logic [15:0] read_only[$] = '{
      REG_ID,
      REG_STATUS,
      REG_Z_FORMAT + ACTIVE_OFFSET,
      REG_Z_DET + ACTIVE_OFFSET,
      REG_Z_START + ACTIVE_OFFSET,
      REG_METRICS,
      REG_METRICS + 16'h28,
      REG_METRICS + 16'h3C
  };
  logic [15:0] write_only[$] = '{
      REG_CMD,
      WIN_EDGE,
      WIN_EDGE + 16'h7FC,
      WIN_CODEBOOK,
      WIN_BRANCH,
      WIN_BRANCH + 16'h4C,
      REG_EDGE_PARAM
  };
  logic [15:0] unmapped[$] = '{
      16'h020,
      16'h0FC,
      16'h138,
      16'h13C,
      16'h170,
      16'h1FC,
      16'h270,
      16'h300,
      16'h30C,
      16'h334,
      16'h480,
      16'h0800,
      16'h1C50,
      16'h1CFC,
      16'h1D04,
      16'h2000,
      16'hFFFC,
      16'h0001,
      16'h0102,
      16'h0203,
      16'h1001
  };
  logic [31:0] data;
  bit error;
  bit done;

  // Refuse writes to read-only registers without effect
  $display("tb_top:   checking register-map access errors");
  foreach (read_only[i]) apb.expect_write_error(read_only[i], 32'hFFFF_FFFF, "read-only register");
  apb.expect_read(REG_ID, 32'h5750_0100, "ID unchanged by a refused write");
  apb.expect_read(REG_STATUS, 32'h0, "STATUS unchanged by a refused write", 32'hFF_03FE);

  // Read write-only registers and windows as zero
  foreach (write_only[i]) apb.expect_read(write_only[i], 32'h0, "write-only register reads zero");

  // Refuse unmapped and unaligned addresses
  foreach (unmapped[i]) begin
    apb.expect_write_error(unmapped[i], 32'h0, "unmapped address");
    apb.expect_read_error(unmapped[i], "unmapped address");
  end

  // Refuse partial writes without effect
  apb.write(REG_Z_LEAD, 32'h0000_1111);
  apb.access(1'b1, REG_Z_LEAD, 32'h0000_2222, data, error, done, 0, 4'h3);
  check(done && error, "write with PSTRB 0011 ends with PSLVERR");
  apb.access(1'b1, REG_Z_LEAD, 32'h0000_3333, data, error, done, 0, 4'h0);
  check(done && error, "write with PSTRB 0000 ends with PSLVERR");
  apb.expect_read(REG_Z_LEAD, 32'h0000_1111, "partial writes had no effect");

  // Refuse unknown command codes and table 3
  fw.expect_command(4'd0, 0, 0, 1, "command op 0");
  for (int op = 6; op < 16; op++) fw.expect_command(4'(op), 0, 0, 1, "undefined command op");
  fw.expect_command(OP_OPEN, 3, 1, 1, "open of table 3");
  fw.expect_command(OP_CLOSE, 3, 0, 1, "close of table 3");
  apb.expect_read(REG_STATUS, 32'h0, "refused commands opened nothing", 32'h3F << STATUS_OPEN_LSB);

  // Read FLUSH as zero and PPROT ignored
  apb.write(REG_CTRL, 32'h3);
  apb.expect_read(REG_CTRL, 32'h1, "CTRL keeps HOLD_EN and reads FLUSH as zero");
  apb.expect_read(REG_IRQ_STATUS, 32'h1 << `WP_IRQ_FLUSH, "FLUSH interrupt after a flush",
                  32'h1 << `WP_IRQ_FLUSH);
  apb.write(REG_CTRL, 32'h0);
  apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  apb.expect_read(REG_IRQ_ENABLE, 32'h0000_00FF, "IRQ_ENABLE holds only its eight causes");
  apb.write(REG_IRQ_ENABLE, 32'h0);
endtask

// Duplicate codeword met by the next transfer
localparam int DUP_GAP_MAX = 5;
localparam int DUP_FOLLOW_CLOSE = 0;
localparam int DUP_FOLLOW_STATUS = 1;
localparam int DUP_FOLLOW_IRQ = 2;
localparam int DUP_FOLLOW_OTHER = 3;
localparam int DUP_PAIRS = 6;

// Run one transfer after a number of idle cycles, back to back with the last at zero. The caller
// must stand at the falling edge where the last transfer returned.
task automatic spaced_access(int idle_cycles, bit write, logic [15:0] addr, logic [31:0] wdata,
                             output logic [31:0] rdata, output bit error, input string what);
  bit done;
  repeat (idle_cycles) @(negedge clk);
  apb.access(write, addr, wdata, rdata, error, done, 1);
  check(done, $sformatf("%s: transfer at 0x%04h completes", what, addr));
endtask

// Write three codewords back to back and repeat one of them, then place CLOSE, a STATUS read or an
// IRQ_STATUS read after a number of idle cycles. A bank of another table is open beside the
// codebook bank, and the last four followers close that bank instead.
task automatic duplicate_case(int bank, int pair, int gap, int follower, int other, int index);
  int other_table = (other < 2) ? TABLE_EDGE : TABLE_BRANCH;
  int other_bank = other % 2;
  int source = (pair < 3) ? 2 : 0;
  int pair_gap = (pair % 3 == 2) ? 3 : pair % 3;
  logic [31:0] book_open = 32'h1 << (STATUS_OPEN_LSB + 2 * TABLE_CODEBOOK + bank);
  logic [31:0] other_open = 32'h1 << (STATUS_OPEN_LSB + 2 * other_table + other_bank);
  logic [31:0] load_error = 32'h1 << STATUS_LOAD_ERR;
  logic [31:0] irq_tblerr = 32'h1 << `WP_IRQ_TBLERR;
  logic [31:0] words[3];
  logic [31:0] edge_entry = 0;
  logic [31:0] data;
  logic [31:0] still_open;
  bit error;
  string what;
  string name;
  case (follower)
    DUP_FOLLOW_CLOSE: name = "CLOSE";
    DUP_FOLLOW_STATUS: name = "STATUS read";
    DUP_FOLLOW_IRQ: name = "IRQ_STATUS read";
    default: name = $sformatf("CLOSE of table %0d bank %0d", other_table, other_bank);
  endcase
  what = $sformatf(
      "codebook bank %0d, copy of word %0d after %0d idle, %s after %0d idle",
      bank,
      source,
      pair_gap,
      name,
      gap
  );
  foreach (words[i]) words[i] = 32'((index * 97 + i * 331 + 5) % 1024);
  edge_entry[`WP_TEDGE_END_BIT] = 1'b1;

  // Open the codebook bank and a bank of another table
  fw.expect_command(OP_OPEN, TABLE_CODEBOOK, bank, 0, {what, ": OPEN of the codebook bank"});
  fw.expect_command(OP_OPEN, other_table, other_bank, 0, {what, ": OPEN of the other bank"});
  // Forget the other bank's earlier load, because tables outlast the reset of later tests
  if (other_table == TABLE_EDGE) begin
    apb.write(WIN_EDGE, edge_entry);
    apb.write(REG_EDGE_PARAM, 32'h0);
    bank_code[other_bank] = -1;
  end else begin
    apb.write(WIN_BRANCH, 32'hFFFF_FFFF);
    bank_branch[other_bank] = -1;
  end
  apb.expect_read(REG_STATUS, book_open | other_open, {what, ": STATUS before the load"});

  // Write the words, then the copy
  @(negedge clk);
  foreach (words[i]) spaced_access(0, 1'b1, WIN_CODEBOOK + 16'(4 * i), words[i], data, error, what);
  check_eq({what, ": irq low before the copy"}, bus.irq, 1'b0);
  spaced_access(pair_gap, 1'b1, WIN_CODEBOOK + 16'd12, words[source], data, error, what);
  check(!error, {what, ": the copy is written without PSLVERR"});

  // Meet the duplicate with the follower
  case (follower)
    DUP_FOLLOW_CLOSE: begin
      spaced_access(gap, 1'b1, REG_CMD, fw.cmd_word(OP_CLOSE, TABLE_CODEBOOK, bank), data, error,
                    what);
      check(error, {what, ": CLOSE refused"});
    end
    DUP_FOLLOW_STATUS: begin
      spaced_access(gap, 1'b0, REG_STATUS, 32'h0, data, error, what);
      check(!error, {what, ": STATUS read accepted"});
      check_eq({what, ": STATUS shows the load error"}, data, book_open | other_open | load_error);
    end
    DUP_FOLLOW_IRQ: begin
      spaced_access(gap, 1'b0, REG_IRQ_STATUS, 32'h0, data, error, what);
      check(!error, {what, ": IRQ_STATUS read accepted"});
      check_eq({what, ": IRQ_STATUS holds TBLERR"}, data, irq_tblerr);
    end
    default: begin
      spaced_access(gap, 1'b1, REG_CMD, fw.cmd_word(OP_CLOSE, other_table, other_bank), data, error,
                    what);
      check(!error, {what, ": CLOSE of the other bank accepted"});
    end
  endcase

  // Check the bank, the interrupt and CLOSE once the error has settled
  still_open = book_open | ((follower >= DUP_FOLLOW_OTHER) ? 32'h0 : other_open);
  repeat (4) @(negedge clk);
  check_eq({what, ": irq high"}, bus.irq, 1'b1);
  apb.expect_read(REG_STATUS, still_open | load_error, {what, ": STATUS after the duplicate"});
  apb.expect_read(REG_IRQ_STATUS, irq_tblerr, {what, ": IRQ_STATUS after the duplicate"});
  fw.expect_command(OP_CLOSE, TABLE_CODEBOOK, bank, 1, {what, ": later CLOSE"});

  // Reopen, write a word again without error and close every bank
  fw.expect_command(OP_OPEN, TABLE_CODEBOOK, bank, 0, {what, ": reopen"});
  apb.write(WIN_CODEBOOK, words[source]);
  apb.expect_read(REG_STATUS, still_open, {what, ": reopen cleared the load error"});
  fw.expect_command(OP_CLOSE, TABLE_CODEBOOK, bank, 0, {what, ": CLOSE after the reopen"});
  if (follower < DUP_FOLLOW_OTHER)
    fw.expect_command(OP_CLOSE, other_table, other_bank, 0, {what, ": CLOSE of the other bank"});
  apb.write(REG_IRQ_STATUS, irq_tblerr);
  @(negedge clk);
  check_eq({what, ": irq low once TBLERR is cleared"}, bus.irq, 1'b0);
  apb.expect_read(REG_STATUS, 32'h0, {what, ": every bank closed"});
endtask

// Place each follower after a duplicate codeword at every spacing, in both codebook banks
task automatic duplicate_placements(int followers[$]);
  int index = 0;
  apb.write(REG_IRQ_ENABLE, 32'h1 << `WP_IRQ_TBLERR);
  for (int bank = 0; bank < 2; bank++) begin
    $display("tb_top:   duplicate codewords in codebook bank %0d", bank);
    for (int pair = 0; pair < DUP_PAIRS; pair++) begin
      for (int gap = 0; gap <= DUP_GAP_MAX; gap++) begin
        foreach (followers[i]) begin
          int other = index % 4;
          if (followers[i] >= DUP_FOLLOW_OTHER) other = followers[i] - DUP_FOLLOW_OTHER;
          duplicate_case(bank, pair, gap, followers[i], other, index);
          index++;
        end
      end
    end
  end
  $display("tb_top:   %0d placements checked", index);
endtask

// CLOSE of the codebook bank, CLOSE of another open bank and STATUS after a duplicate codeword
task automatic test_apb_duplicate_close();
  int followers[$] = '{
      DUP_FOLLOW_CLOSE,
      DUP_FOLLOW_STATUS,
      DUP_FOLLOW_OTHER,
      DUP_FOLLOW_OTHER + 1,
      DUP_FOLLOW_OTHER + 2,
      DUP_FOLLOW_OTHER + 3
  };
  duplicate_placements(followers);
endtask

// IRQ_STATUS read after a duplicate codeword
task automatic test_apb_duplicate_irq();
  int followers[$] = '{DUP_FOLLOW_IRQ};
  duplicate_placements(followers);
endtask
