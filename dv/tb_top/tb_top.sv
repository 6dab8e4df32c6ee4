// Top-level testbench
`include "wp_defs.vh"

module tb_top;
  import tb_pkg::*;

  localparam int HALF_PERIOD_PS = 833;
  localparam int RESET_CYCLES = 16;

  logic clk = 1'b0;
  tb_if bus (.clk(clk));

  // Clock at 600 MHz
  always begin
    #(HALF_PERIOD_PS) clk = 1'b1;
    #(HALF_PERIOD_PS + 1) clk = 1'b0;
  end

  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  wp_top u_dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .adc_data     (bus.adc_data),
      .rgate        (bus.rgate),
      .wgate        (bus.wgate),
      .m_axis_tdata (bus.m_axis_tdata),
      .m_axis_tlast (bus.m_axis_tlast),
      .m_axis_tuser (bus.m_axis_tuser),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .s_axis_tdata (bus.s_axis_tdata),
      .s_axis_tlast (bus.s_axis_tlast),
      .s_axis_tvalid(bus.s_axis_tvalid),
      .s_axis_tready(bus.s_axis_tready),
      .wphy_pull    (bus.wphy_pull),
      .wphy_valid   (bus.wphy_valid),
      .wphy_nrz     (bus.wphy_nrz),
      .wphy_precomp (bus.wphy_precomp),
      .s_apb_psel   (bus.psel),
      .s_apb_penable(bus.penable),
      .s_apb_pwrite (bus.pwrite),
      .s_apb_paddr  (bus.paddr),
      .s_apb_pwdata (bus.pwdata),
      .s_apb_pstrb  (bus.pstrb),
      .s_apb_pprot  (bus.pprot),
      .s_apb_prdata (bus.prdata),
      .s_apb_pready (bus.pready),
      .s_apb_pslverr(bus.pslverr),
      .irq          (bus.irq)
  );

  // Bench components
  mailbox #(tb_sector) gates = new();
  mailbox #(tb_packet) packets = new();
  tb_apb apb;
  tb_fw fw;
  tb_formatter formatter;
  tb_sink sink;
  tb_scoreboard scoreboard;

  int tests_passed = 0;
  int tests_failed = 0;
  string failed_names[$];

  // Hold reset and clear every bench component
  task automatic hard_reset(int cycles = RESET_CYCLES);
    @(negedge clk);
    bus.rst_n <= 1'b0;
    apb.idle();
    formatter.reset();
    bus.s_axis_tdata <= '0;
    bus.s_axis_tlast <= 1'b0;
    bus.s_axis_tvalid <= 1'b0;
    bus.wphy_pull <= 1'b0;
    sink.stall_from = -1;
    sink.ready_percent = 100;
    repeat (cycles) @(negedge clk);
    scoreboard.reset();
    bus.rst_n <= 1'b1;
  endtask

  // Wait until every gate has its packet
  task automatic drain(int max_cycles);
    int waited = 0;
    while ((formatter.pending() > 0 || scoreboard.outstanding() > 0) && waited < max_cycles) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    check(formatter.pending() == 0 && scoreboard.outstanding() == 0, $sformatf(
          "every read gate gave its packet within %0d cycles (%0d gates left)",
          max_cycles,
          formatter.pending() + scoreboard.outstanding()
          ));
  endtask

  // Reset value of a zone register
  function automatic logic [31:0] reset_value(logic [15:0] offset);
    return 32'h0;
  endfunction

  task automatic expect_active_reset(string what);
    tb_zone zone = new();
    logic [15:0] list[$];
    zone.offsets(list);
    foreach (list[i]) apb.expect_read(list[i] + ACTIVE_OFFSET, reset_value(list[i]), what);
  endtask

  // Settings of a 512-byte sector at 2.2 Gb/s
  function automatic tb_zone default_zone();
    tb_zone zone = new();
    zone.size4k = 0;
    zone.nb = 16;
    zone.mb = 4;
    zone.coded = 4096;
    zone.sync_pri = 16'hA3D2;
    zone.sync_bak = 16'h5C8E;
    zone.bak_off = 48;
    zone.sync_win = 64;
    zone.sync_tol = 1;
    zone.lead = 700;
    return zone;
  endfunction

  // Wait for a number of gates since reset
  task automatic wait_gate_count(int count, int max_cycles);
    int waited = 0;
    while (formatter.gate_count < count && waited < max_cycles) begin
      @(negedge clk);
      waited++;
    end
    check(formatter.gate_count >= count, $sformatf("read gate %0d raised", count - 1));
  endtask

  // Open, write and close an edge-list bank
  task automatic load_code(tb_code code, int bank, output bit refused);
    logic [31:0] entries[$];
    code.entries(entries);
    $display("tb_top:   loading %s into edge bank %0d", code.path, bank);
    fw.load_table(TABLE_EDGE, bank, entries, code.param(), refused);
    if (!refused) bank_code[bank] = tb_code_open(code.path);
  endtask

  // Queue a gate carrying no sector
  function automatic tb_sector empty_gate(string name, tb_zone zone, int cycles);
    tb_sector sector = new(name, zone);
    for (int i = 0; i < cycles; i++) sector.adc.push_back('0);
    sector.gate_cycles = cycles;
    sector.outcomes_allowed = 8'h0C;
    return sector;
  endfunction

  // Compare the active set with a zone
  task automatic expect_active(tb_zone zone, string what);
    logic [15:0] list[$];
    zone.offsets(list);
    foreach (list[i]) apb.expect_read(list[i] + ACTIVE_OFFSET, zone.word(list[i]), what);
  endtask

  task automatic expect_shadow(tb_zone zone, string what);
    logic [15:0] list[$];
    zone.offsets(list);
    foreach (list[i]) apb.expect_read(list[i], zone.word(list[i]), what);
  endtask

  // Sector builder state
  int bank_code[2] = '{-1, -1};
  int sector_seed = 0;
  localparam int GATE_TAIL_CYCLES = 256;
  localparam int POSTAMBLE_BITS = 64;

  // Build a noiseless sector of user data for a zone
  function automatic tb_sector make_sector(tb_zone zone, string name, int pattern = 0);
    tb_sector sector = new(name, zone);
    int media_bits;
    int words;
    sector_seed++;
    media_bits = tb_sector_build(
        bank_code[zone.ebank],
        zone.pper,
        zone.size4k,
        zone.scr_en,
        zone.scr_seed,
        zone.pre_en,
        zone.pre_len,
        zone.sync_pri,
        zone.sync_bak,
        zone.bak_off,
        POSTAMBLE_BITS,
        pattern,
        sector_seed
    );
    if (media_bits <= 0) begin
      fail($sformatf("%s: no code loaded in edge bank %0d for the sector builder", name, zone.ebank
           ));
      return empty_gate(name, zone, 400);
    end
    words = tb_render_ideal(
        2.4 / zone.rate_gbps,
        0.0,
        zone.target[0],
        zone.target[1],
        zone.target[2],
        zone.target[3],
        zone.target[4],
        3.0,
        0
    );
    for (int i = 0; i < words; i++) sector.adc.push_back(tb_adc_word(i));

    // Keep the gate up past the front-end latency
    repeat (GATE_TAIL_CYCLES) sector.adc.push_back('0);
    sector.gate_cycles = sector.adc.size();

    // Expect the user data back with a clean status
    sector.data = new[sector.beats()];
    foreach (sector.data[i]) sector.data[i] = tb_user_beat(i);
    sector.data_known = 1;
    sector.outcomes_allowed = 8'h01;
    sector.status_mask = '0;
    sector.status_mask[`WP_TU_CUT_BIT] = 1'b1;
    sector.status_mask[`WP_TU_BACKUP_BIT] = 1'b1;
    sector.status_mask[`WP_TU_TA_BIT] = 1'b1;
    sector.status_mask[`WP_TU_RETRY_BIT] = 1'b1;
    sector.status_mask[`WP_TU_INVALID_BIT] = 1'b1;
    sector.status_mask[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W] = '1;
    sector.status_expected = '0;
    return sector;
  endfunction

  `include "tb_tests_apb.svh"

  // Run one test by name
  task automatic dispatch(string name, output bit known);
    known = 1;
    case (name)
      "apb_reset": test_apb_reset();
      "apb_shadow_commit": test_apb_shadow_commit();
      "apb_errors": test_apb_errors();
      "apb_bank_in_use": test_apb_bank_in_use();
      "apb_reset_edges": test_apb_reset_edges();
      default: known = 0;
    endcase
  endtask

  function automatic int test_cycle_limit(string name);
    if (name.substr(0, 4) == "long_") return 2_000_000;
    return 400_000;
  endfunction

  task automatic run_test(string name);
    bit known = 1;
    bit timed_out = 0;
    int limit = test_cycle_limit(name);
    longint started;
    checks_passed = 0;
    checks_failed = 0;
    $display("tb_top: test %s started", name);
    hard_reset();
    started = bus.cycle;
    fork
      dispatch(name, known);
      begin
        repeat (limit) @(posedge clk);
        timed_out = 1;
      end
    join_any
    disable fork;
    scoreboard.report();
    if (!known) fail($sformatf("no test named %s", name));
    if (timed_out) fail($sformatf("watchdog: test did not finish in %0d cycles", limit));
    if (checks_passed + checks_failed == 0) fail("the test ran no check");
    if (checks_failed == 0) begin
      tests_passed++;
      $display("TEST %s PASS (%0d checks, %0d cycles)", name, checks_passed, bus.cycle - started);
    end else begin
      tests_failed++;
      failed_names.push_back(name);
      $display("TEST %s FAIL (%0d of %0d checks failed, %0d cycles)", name, checks_failed,
               checks_failed + checks_passed, bus.cycle - started);
    end
  endtask

  // Expand the test selection
  function automatic void select_tests(string selection, ref string list[$]);
    string ci_set[$] = '{
        "apb_reset",
        "apb_shadow_commit",
        "apb_errors",
        "apb_bank_in_use",
        "apb_reset_edges"
    };
    string long_set[$] = '{};
    string item;
    int start = 0;
    list.delete();
    for (int i = 0; i <= selection.len(); i++) begin
      if (i == selection.len() || selection[i] == ",") begin
        item  = selection.substr(start, i - 1);
        start = i + 1;
        if (item == "all") begin
          foreach (ci_set[k]) list.push_back(ci_set[k]);
        end else if (item == "long" || item == "long_*") begin
          foreach (long_set[k]) list.push_back(long_set[k]);
        end else if (item.len() > 0 && item[item.len()-1] == "*") begin
          string prefix = item.substr(0, item.len() - 2);
          foreach (ci_set[k])
          if (ci_set[k].substr(0, prefix.len() - 1) == prefix) list.push_back(ci_set[k]);
          foreach (long_set[k])
          if (long_set[k].substr(0, prefix.len() - 1) == prefix) list.push_back(long_set[k]);
        end else if (item.len() > 0) begin
          list.push_back(item);
        end
      end
    end
  endfunction

  // Start the components
  initial begin
    bus.cycle = 0;
    bus.rst_n = 1'b0;
    bus.m_axis_tready = 1'b0;
    apb = new(bus);
    fw = new(apb);
    formatter = new(bus, gates);
    sink = new(bus, packets);
    scoreboard = new(gates, packets);
    apb.idle();
    formatter.reset();
    fork
      formatter.run();
      sink.run();
      scoreboard.run();
    join_none
  end

  // Run the selected tests
  initial begin
    string selection;
    string list[$];
    if (!$value$plusargs("test=%s", selection)) selection = "all";
    if ($test$plusargs("verbose")) verbose = 1;
    select_tests(selection, list);
    #1;
    $display("tb_top: running %0d tests (%s)", list.size(), selection);
    foreach (list[i]) run_test(list[i]);
    foreach (failed_names[i]) $display("tb_top: failed test %s", failed_names[i]);
    if (list.size() == 0) begin
      $display("tb_top: no test selected");
      tests_failed++;
    end
    $display("tb_top: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_top: failing tests");
    $finish;
  end

endmodule
