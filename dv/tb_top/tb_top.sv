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

  // irq after reset
  longint irq_reset_end = 0;
  longint irq_checked_cycles = 0;
  longint irq_checked_later = 0;
  int irq_resets = 0;
  int irq_violations = 0;
  bit irq_in_reset = 1'b1;
  bit irq_watching = 1'b0;
  bit irq_reported = 1'b0;

  // Sample the ports as the rising edge takes them. Reset clears both interrupt registers, so
  // irq must stay low until a write to IRQ_ENABLE ends without PSLVERR. Checking stops in the
  // access phase of that write, a cycle before the registered irq can follow it.
  always @(posedge clk) begin
    if (bus.rst_n !== 1'b1) begin
      irq_in_reset = 1'b1;
      irq_watching = 1'b0;
    end else begin

      // Restart the rule at every rise of rst_n
      if (irq_in_reset) begin
        irq_in_reset  = 1'b0;
        irq_watching  = 1'b1;
        irq_reported  = 1'b0;
        irq_reset_end = bus.cycle;
        irq_resets++;
      end

      // Stop at the first accepted IRQ_ENABLE write
      if (bus.psel === 1'b1 && bus.penable === 1'b1 && bus.pwrite === 1'b1 &&
          bus.paddr === REG_IRQ_ENABLE && bus.pready === 1'b1 && bus.pslverr !== 1'b1)
        irq_watching = 1'b0;

      // Check irq known, and low while watching
      if (bus.irq !== 1'b0 && bus.irq !== 1'b1) begin
        irq_violations++;
        if (!irq_reported) fail($sformatf("irq is unknown at cycle %0d", bus.cycle));
        irq_reported = 1'b1;
      end else if (irq_watching && bus.irq === 1'b1) begin
        irq_violations++;
        if (!irq_reported)
          fail($sformatf(
               "irq high at cycle %0d, %0d cycles after reset ended, with no IRQ_ENABLE write",
               bus.cycle,
               bus.cycle - irq_reset_end
               ));
        irq_reported = 1'b1;
      end
      if (irq_watching) begin
        irq_checked_cycles++;
        if (irq_resets > 1) irq_checked_later++;
      end
    end
  end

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

  // Track and sector builder state
  int code_nb[2] = '{0, 0};
  int hard_flips = 40;
  longint reset_cycle = 0;
  real track_ratio = 2.4 / 2.2;
  int sector_seed = 0;
  localparam int POSTAMBLE_BITS = 32;
  localparam int GAP_CYCLES = 48;

  // Hold reset and clear every bench component
  task automatic hard_reset(int cycles = RESET_CYCLES);
    @(negedge clk);
    bus.rst_n <= 1'b0;
    bus.wgate <= 1'b0;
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
    sink.stop_after_beats = -1;
    sink.stopped = 0;
    reset_cycle = bus.cycle + 1;
    bus.rst_n <= 1'b1;
  endtask

  // Wait until every gate has its packet
  task automatic drain(int max_cycles);
    int waited = 0;
    tb_track_skip(256, 1, 0);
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

  // Settings of a 512-byte sector at 2.2 Gb/s on the PR(12321) target
  function automatic tb_zone default_zone(real rate_gbps = 2.2);
    tb_zone zone = new();
    zone.rate_gbps = rate_gbps;
    zone.size4k = 0;
    zone.nb = 16;
    zone.mb = 4;
    zone.coded = 4096;
    zone.scr_en = 1;
    zone.scr_seed = 16'h2468;
    zone.target = '{8, 16, 24, 16, 8};
    zone.step = int'(2.4 / rate_gbps * 16384.0 + 0.5);
    zone.dc_shift = 0;
    zone.kp_acq = 7;
    zone.ki_acq = 10;
    zone.kp_trk = 8;
    zone.ki_trk = 11;
    zone.acq_len = 200;
    zone.agc_tgt = 40;
    zone.agc_shift = 4;
    zone.eq_mu = 0;
    zone.eq_freeze = 1;
    foreach (zone.eq_tap[i]) zone.eq_tap[i] = 0;
    zone.eq_tap[4] = 32;
    zone.sync_pri = 16'hFCB3;
    zone.sync_bak = 16'hD61F;
    zone.start = 4'hF;
    zone.pre_len = 128;
    zone.sync_tol = 2;
    zone.sync_win = 160;
    zone.bak_off = 32;
    zone.lead = 700;
    zone.pmem = 32;
    zone.sdet = 8;
    zone.sdec = 8;
    zone.gbud = 4;
    zone.lbud = 5;
    foreach (zone.ddnp_pred[c]) begin
      zone.ddnp_pred[c]   = 0;
      zone.ddnp_weight[c] = 32;
      zone.ddnp_bias[c]   = 0;
    end
    return zone;
  endfunction

  // Settings of a 4 KiB sector with the 96-block code
  function automatic tb_zone zone_4k(real rate_gbps = 2.2);
    tb_zone zone = default_zone(rate_gbps);
    zone.size4k = 1;
    zone.nb = 96;
    zone.mb = 8;
    zone.coded = 32768;
    zone.lead = 2600;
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
    if (!refused) begin
      bank_code[bank] = wp_dpi_code_open(code.path);
      code_nb[bank]   = code.nb;
    end
  endtask

  task automatic load_code_file(string path, int bank);
    tb_code code = new();
    bit refused;
    void'(code.load(path));
    load_code(code, bank, refused);
    check(!refused, $sformatf("load of %s into edge bank %0d", path, bank));
  endtask

  // Open, write and close a codebook bank from a codebook file
  task automatic load_codebook_file(string path, int bank);
    logic [31:0] entries[$];
    int handle = wp_dpi_codebook_open(path);
    int info;
    bit refused;
    if (handle < 0) begin
      fail($sformatf("cannot open codebook %s", path));
      return;
    end
    info = wp_dpi_codebook_word(handle, -1);
    for (int i = 0; i < (1 << (info & 15)); i++) entries.push_back(wp_dpi_codebook_word(handle, i));
    $display("tb_top:   loading %s into codebook bank %0d", path, bank);
    fw.load_table(TABLE_CODEBOOK, bank, entries, 0, refused);
    check(!refused, $sformatf("load of %s into codebook bank %0d", path, bank));
    if (!refused) bank_book[bank] = handle;
  endtask

  // Open, write and close a branch-table bank from a branch-table file
  task automatic load_branch_file(string path, int bank);
    logic [31:0] entries[$];
    int handle = wp_dpi_branch_open(path);
    bit refused;
    if (handle < 0) begin
      fail($sformatf("cannot open branch table %s", path));
      return;
    end
    for (int p = 0; p < wp_dpi_branch_word(handle, -1); p++)
      entries.push_back(wp_dpi_branch_word(handle, p));
    $display("tb_top:   loading %s into branch bank %0d", path, bank);
    fw.load_table(TABLE_BRANCH, bank, entries, 0, refused);
    check(!refused, $sformatf("load of %s into branch bank %0d", path, bank));
    if (!refused) bank_branch[bank] = handle;
  endtask

  // Open a channel and start playing it from the next cycle
  task automatic open_track(real rate_gbps, int kind = CH_TANH, real density = 1.5,
                            bit noiseless = 1, real snr_db = 30.0, real dc_frac = 0.0,
                            real jitter_frac = 0.0, real freq_offset = 0.0, real phase = 0.0,
                            int seed = 1, real adc_scale = 16.0, real mra = 0.0);
    track_ratio = 2.4 / rate_gbps;
    if (tb_track_open(
            kind,
            density,
            track_ratio,
            snr_db,
            dc_frac,
            jitter_frac,
            int'(noiseless),
            freq_offset,
            phase,
            adc_scale,
            seed
        ) < 0)
      fail("channel model refused the track settings");
    if (mra != 0.0 && tb_track_set(CHP_MRA, mra) < 0) fail("channel model refused the asymmetry");
    formatter.start_track();
    $display("tb_top:   track at %0.1f Gb/s, %s channel, density %0.2f, %s%s", rate_gbps,
             kind == CH_TANH ? "tanh" : "Lorentzian", density, noiseless ? "noiseless" : $sformatf
             ("SNR %0.1f dB", snr_db), mra != 0.0 ? $sformatf(", asymmetry %0.3f", mra) : "");
  endtask

  // Build a sector of random user data for a zone
  function automatic tb_sector make_sector(tb_zone zone, string name, int pattern = 0,
                                           int book_h = -2);
    tb_sector sector = new(name, zone);
    int bits;
    sector_seed++;
    if (book_h == -2) book_h = zone.bc_en ? bank_book[zone.bc_bank] : -1;
    bits = tb_sector_build(
        bank_code[zone.ebank],
        book_h,
        zone.pper,
        int'(zone.size4k),
        int'(zone.scr_en),
        int'(zone.scr_seed),
        int'(zone.pre_en),
        zone.pre_len,
        int'(zone.sync_pri),
        int'(zone.sync_bak),
        zone.bak_off,
        POSTAMBLE_BITS,
        pattern,
        sector_seed
    );
    if (bits <= 0) fail($sformatf("%s: the model could not build the sector", name));
    sector.media_bits = bits;
    sector.data = new[sector.beats()];
    foreach (sector.data[i]) sector.data[i] = tb_user_beat(i);
    return sector;
  endfunction

  // Place the built sector on the track after the play position
  function automatic void place_sector(tb_sector sector, int gap_cycles = GAP_CYCLES,
                                       int align_bits = 0, real asperity = 0.0);
    longint cursor_bits = longint'($ceil(real'(formatter.track_cycle + 64) * 4.0 / track_ratio));
    longint first;
    int gap_bits = int'($ceil(real'(gap_cycles) * 4.0 / track_ratio));
    if (tb_track_bits() < cursor_bits) tb_track_skip(cursor_bits - tb_track_bits(), 1, sector_seed);

    // Start on a repeat of the sample grid when asked
    if (align_bits > 0 && (tb_track_bits() + gap_bits) % align_bits != 0)
      tb_track_skip(align_bits - (tb_track_bits() + gap_bits) % align_bits, 1, sector_seed);
    // Put an asperity in the middle of this sector only
    void'(tb_track_set(CHP_TA_AMP, asperity));
    if (asperity != 0.0) begin
      void'(tb_track_set(CHP_TA_START, real'(tb_track_bits() + gap_bits + sector.media_bits / 2)));
      void'(tb_track_set(CHP_TA_RISE, 20.0));
      void'(tb_track_set(CHP_TA_DECAY, 200.0));
    end
    first = tb_track_add(gap_bits, sector_seed);
    void'(tb_track_set(CHP_TA_AMP, 0.0));
    sector.rise_cycle = (first + 3) / 4;
    sector.fall_cycle = (tb_track_bit_sample(tb_track_bits()) + 3) / 4;
    tb_track_skip(64, 1, sector_seed + 1);
    formatter.add(sector);
  endfunction

  function automatic void send_sector(tb_zone zone, string name, bit exact = 0);
    tb_sector sector = make_sector(zone, name);
    sector.exact = exact;
    place_sector(sector);
  endfunction

  // Raise a gate over a stretch of track with no preamble
  function automatic void send_empty_gate(tb_zone zone, string name, int cycles);
    tb_sector sector = new(name, zone);
    longint   cursor_bits = longint'($ceil(real'(formatter.track_cycle + 64) * 4.0 / track_ratio));
    longint   first;
    if (tb_track_bits() < cursor_bits) tb_track_skip(cursor_bits - tb_track_bits(), 1, 7);
    tb_track_skip(longint'($ceil(real'(GAP_CYCLES) * 4.0 / track_ratio)), 1, 9);
    first = tb_track_bit_sample(tb_track_bits());
    tb_track_skip(longint'($ceil(real'(cycles) * 4.0 / track_ratio)), 0, 0);
    sector.rise_cycle = (first + 3) / 4;
    sector.fall_cycle = (tb_track_bit_sample(tb_track_bits()) + 3) / 4;
    sector.outcomes_allowed = 8'h04;
    formatter.add(sector);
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

  `include "tb_tests_apb.svh"
  `include "tb_tests_read.svh"
  `include "tb_tests_sched.svh"
  `include "tb_tests_write.svh"
  `include "tb_tests_metrics.svh"
  `include "tb_tests_mtr.svh"
  `include "tb_tests_format.svh"
  `include "tb_tests_sync.svh"
  `include "tb_tests_uc1.svh"
  `include "tb_tests_fe.svh"
  `include "tb_tests_invariant.svh"
  `include "tb_tests_queue.svh"
  `include "tb_tests_edges.svh"
  `include "tb_tests_frame.svh"
  `include "tb_tests_erase.svh"
  `include "tb_cover.svh"

  // Run one test by name
  task automatic dispatch(string name, output bit known);
    known = 1;
    case (name)
      "apb_reset": test_apb_reset();
      "apb_shadow_commit": test_apb_shadow_commit();
      "apb_errors": test_apb_errors();
      "apb_bank_in_use": test_apb_bank_in_use();
      "apb_reset_edges": test_apb_reset_edges();
      "apb_irq_reset": test_apb_irq_reset();
      "apb_duplicate_close": test_apb_duplicate_close();
      "apb_duplicate_irq": test_apb_duplicate_irq();
      "clean_2g2_512": test_clean_2g2_512();
      "clean_2g2_4k": test_clean_2g2_4k();
      "clean_1g5_512": test_clean_1g5_512();
      "clean_0g9_512": test_clean_0g9_512();
      "zone_change": test_zone_change();
      "cut_pressure": test_cut_pressure();
      "never_converge": test_never_converge();
      "thermal_asperity": test_thermal_asperity();
      "asperity_erased_codeword": test_asperity_erased_codeword();
      "asperity_uncovered_column": test_asperity_uncovered_column();
      "sync_marks": test_sync_marks();
      "mark_last_window": test_mark_last_window();
      "gate_drop": test_gate_drop();
      "overrun": test_overrun();
      "retry_hold": test_retry_hold();
      "flush_beat_200": test_flush_beat_200();
      "flush_fail": test_flush_fail();
      "reset_traffic": test_reset_traffic();
      "noisy_512": test_noisy_512();
      "hold_release": test_hold_release();
      "hold_retry": test_hold_retry();
      "hold_cut": test_hold_cut();
      "mtr_invalid": test_mtr_invalid();
      "recovery_traffic": test_recovery_traffic();
      "overrun_sizes": test_overrun_sizes();
      "retry_repeat": test_retry_repeat();
      "retry_pslverr": test_retry_pslverr();
      "retry_stream": test_retry_stream();
      "retry_zone_change": test_retry_zone_change();
      "metrics_frontend": test_metrics_frontend();
      "metrics_events": test_metrics_events();
      "metrics_lowrel_globals": test_metrics_lowrel_globals();
      "metrics_snapshot_edge": test_metrics_snapshot_edge();
      "metrics_stalls": test_metrics_stalls();
      "edge_list_short": test_edge_list_short();
      "edge_list_nb": test_edge_list_nb();
      "sync_statistic": test_sync_statistic(40);
      "long_clean_0g9_4k": test_long_clean_0g9_4k();
      "long_clean_1g5_4k": test_long_clean_1g5_4k();
      "long_clean_eepr4": test_long_clean_eepr4();
      "long_use_case_1": test_long_use_case_1();
      "long_use_case_1_full": test_long_use_case_1_full();
      "long_use_case_1_op": test_long_use_case_1_op();
      "uc1_search": test_uc1_search();
      "long_sync_statistic": test_sync_statistic(1000);
      "long_sync_0g9": test_sync_zone(0.9, 1000);
      "long_sync_1g5": test_sync_zone(1.5, 1000);
      "long_sync_2g2": test_sync_zone(2.2, 1000);
      default: begin
        dispatch_mtr(name, known);
        if (!known) dispatch_format(name, known);
        if (!known) dispatch_sync(name, known);
        if (!known) dispatch_write(name, known);
        if (!known) dispatch_fe(name, known);
        if (!known) dispatch_invariant(name, known);
        if (!known) dispatch_queue(name, known);
        if (!known) dispatch_edges(name, known);
        if (!known) dispatch_frame(name, known);
      end
    endcase
  endtask

  function automatic int test_cycle_limit(string name);
    if (name.substr(0, 4) == "long_") return 3_000_000;
    return 600_000;
  endfunction

  task automatic run_test(string name);
    bit known = 1;
    bit timed_out = 0;
    int limit = test_cycle_limit(name);
    longint started;
    int assertions_before = tb_assert_failures();
    checks_passed = 0;
    checks_failed = 0;
    irq_resets = 0;
    irq_checked_cycles = 0;
    irq_checked_later = 0;
    irq_violations = 0;

    // Start every test from the same sector seed, so that its stimulus does not depend on the
    // tests run before it in the same process
    sector_seed = 0;
    $display("tb_top: test %s started", name);
    hard_reset();
    open_track(2.2);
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
    $display(
        "tb_top:   irq after reset: %0d resets, %0d cycles checked, %0d after a mid-test reset",
        irq_resets, irq_checked_cycles, irq_checked_later);
    if (irq_violations > 1)
      $display("tb_top:   irq was high or unknown in %0d cycles", irq_violations);
    if (!known) fail($sformatf("no test named %s", name));
    if (timed_out) fail($sformatf("watchdog: test did not finish in %0d cycles", limit));
    if (checks_passed + checks_failed == 0) fail("the test ran no check");
    check(tb_assert_failures() == assertions_before, $sformatf(
          "no bound assertion failed (%0d failed)", tb_assert_failures() - assertions_before));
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
        "apb_reset_edges",
        "apb_irq_reset",
        "apb_duplicate_close",
        "apb_duplicate_irq",
        "clean_2g2_512",
        "clean_2g2_4k",
        "noisy_512",
        "cut_pressure",
        "overrun",
        "flush_beat_200",
        "hold_release",
        "reset_traffic",
        "sync_statistic",
        "metrics_frontend",
        "asperity_erased_codeword",
        "asperity_uncovered_column"
    };
    string more_set[$] = '{
        "clean_1g5_512",
        "clean_0g9_512",
        "zone_change",
        "never_converge",
        "thermal_asperity",
        "sync_marks",
        "mark_last_window",
        "gate_drop",
        "retry_hold",
        "hold_retry",
        "hold_cut",
        "mtr_invalid",
        "recovery_traffic",
        "overrun_sizes",
        "retry_repeat",
        "retry_pslverr",
        "retry_stream",
        "retry_zone_change",
        "metrics_events",
        "metrics_lowrel_globals",
        "metrics_snapshot_edge",
        "metrics_stalls",
        "edge_list_short",
        "edge_list_nb",
        "flush_fail"
    };
    string long_set[$] = '{
        "long_clean_0g9_4k",
        "long_clean_1g5_4k",
        "long_clean_eepr4",
        "long_use_case_1",
        "long_use_case_1_full",
        "long_use_case_1_op",
        "long_sync_statistic",
        "long_sync_0g9",
        "long_sync_1g5",
        "long_sync_2g2"
    };
    string item;
    int start = 0;
    write_selection(ci_set, more_set, long_set);
    mtr_selection(ci_set, more_set, long_set);
    format_selection(ci_set, more_set);
    sync_selection(long_set);
    fe_selection(ci_set, more_set, long_set);
    invariant_selection(ci_set, more_set);
    queue_selection(ci_set, more_set);
    edges_selection(ci_set, more_set);
    frame_selection(ci_set, more_set);
    list.delete();
    for (int i = 0; i <= selection.len(); i++) begin
      if (i == selection.len() || selection[i] == ",") begin
        item  = selection.substr(start, i - 1);
        start = i + 1;
        if (item == "ci") begin
          foreach (ci_set[k]) list.push_back(ci_set[k]);
        end else if (item == "all") begin
          foreach (ci_set[k]) list.push_back(ci_set[k]);
          foreach (more_set[k]) list.push_back(more_set[k]);
        end else if (item == "long" || item == "long_*") begin
          foreach (long_set[k]) list.push_back(long_set[k]);
        end else if (item.len() > 0 && item[item.len()-1] == "*") begin
          string prefix = item.substr(0, item.len() - 2);
          foreach (ci_set[k])
          if (ci_set[k].substr(0, prefix.len() - 1) == prefix) list.push_back(ci_set[k]);
          foreach (more_set[k])
          if (more_set[k].substr(0, prefix.len() - 1) == prefix) list.push_back(more_set[k]);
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
    bus.wgate = 1'b0;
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
    tb_assert_keep_going();
    select_tests(selection, list);

    // List the selection without running it
    if ($test$plusargs("list")) begin
      foreach (list[i]) $display("TESTLIST %s", list[i]);
      $finish;
    end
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
