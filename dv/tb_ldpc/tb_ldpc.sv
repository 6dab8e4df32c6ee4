// LDPC decoder unit bench
`timescale 1ps / 1ps
`include "wp_defs.vh"

module tb_ldpc;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_code_load(input string path);
  import "DPI-C" function int tb_code_dense(input int seed);
  import "DPI-C" function int tb_code_drop_column(
    input int h,
    input int column
  );
  import "DPI-C" function int tb_code_widen(
    input int h,
    input int nb
  );
  import "DPI-C" function int tb_column_bit(
    input int h,
    input int pper,
    input int column
  );
  import "DPI-C" function int tb_code_info(
    input int h,
    input int what
  );
  import "DPI-C" function int tb_code_word(
    input int h,
    input int i
  );
  import "DPI-C" function int tb_case(
    input int  h,
    input int  pper,
    input int  coded,
    input int  kind,
    input real sigma,
    input real scale
  );
  import "DPI-C" function int tb_erase(
    input int h,
    input int first,
    input int count
  );
  import "DPI-C" function int tb_case_errors(input int h);
  import "DPI-C" function void tb_llr_block(
    input int b,
    output bit [`WP_BLK_LLR_W-1:0] data
  );
  import "DPI-C" function void tb_store_ext(
    input int b,
    input bit [`WP_BLK_LLR_W-1:0] data
  );
  import "DPI-C" function void tb_store_hard(
    input int b,
    input bit [`WP_Z-1:0] data
  );
  import "DPI-C" function void tb_clear_design();
  import "DPI-C" function int tb_model(
    input  int h,
    input  int pper,
    input  int coded,
    input  int lbud,
    input  int stop_after,
    output int iters,
    output int unsat
  );
  import "DPI-C" function int tb_compare(input int h);
  import "DPI-C" function int tb_model_errors(input int h);

  localparam int HALF_PERIOD_PS = 833;
  localparam int DECODE_LIMIT = 100000;
  localparam int KIND_ZERO = 0;
  localparam int KIND_CODEWORD = 1;
  localparam int KIND_RANDOM = 2;
  localparam int D_4K = 32768;
  localparam int D_512 = 4096;
  localparam int UNSAT_LIST_ERROR = (1 << `WP_TU_UNSAT_W) - 1;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always begin
    #(HALF_PERIOD_PS) clk = 1'b1;
    #(HALF_PERIOD_PS + 1) clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  logic                      dp_flush = 1'b0;
  logic                      tbl_wr_valid = 1'b0;
  logic [    `WP_TSEL_W-1:0] tbl_wr_sel = '0;
  logic                      tbl_wr_bank = 1'b0;
  logic [   `WP_TADDR_W-1:0] tbl_wr_addr = '0;
  logic [              31:0] tbl_wr_data = '0;
  logic                      dec_start_valid = 1'b0;
  logic                      dec_start_ready;
  logic [    `WP_SLOT_W-1:0] dec_slot = '0;
  logic [   `WP_STORE_W-1:0] dec_store = '0;
  logic [    `WP_BIND_W-1:0] dec_bind = '0;
  logic                      dec_stop = 1'b0;
  logic                      dec_done_valid;
  logic                      dec_done_conv;
  logic [  `WP_TU_LOC_W-1:0] dec_done_iters;
  logic [`WP_TU_UNSAT_W-1:0] dec_done_unsat;
  logic [              15:0] dec_done_stalls;
  logic [              15:0] dec_iter_cycles;
  logic                      dld_valid;
  logic                      dld_ready = 1'b0;
  logic [    `WP_SLOT_W-1:0] dld_slot;
  logic [     `WP_BLK_W-1:0] dld_block;
  logic                      dld_rsp_valid = 1'b0;
  logic [ `WP_BLK_LLR_W-1:0] dld_rsp_data = '0;
  logic                      dext_valid;
  logic                      dext_ready = 1'b0;
  logic [    `WP_SLOT_W-1:0] dext_slot;
  logic [     `WP_BLK_W-1:0] dext_block;
  logic [ `WP_BLK_LLR_W-1:0] dext_data;
  logic                      ddec_valid;
  logic                      ddec_ready = 1'b0;
  logic [   `WP_STORE_W-1:0] ddec_store;
  logic [     `WP_BLK_W-1:0] ddec_block;
  logic [         `WP_Z-1:0] ddec_data;

  wp_ldpc_dec u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_sel     (tbl_wr_sel),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .dec_start_valid(dec_start_valid),
      .dec_start_ready(dec_start_ready),
      .dec_slot       (dec_slot),
      .dec_store      (dec_store),
      .dec_bind       (dec_bind),
      .dec_stop       (dec_stop),
      .dec_done_valid (dec_done_valid),
      .dec_done_conv  (dec_done_conv),
      .dec_done_iters (dec_done_iters),
      .dec_done_unsat (dec_done_unsat),
      .dec_done_stalls(dec_done_stalls),
      .dec_iter_cycles(dec_iter_cycles),
      .dld_valid      (dld_valid),
      .dld_ready      (dld_ready),
      .dld_slot       (dld_slot),
      .dld_block      (dld_block),
      .dld_rsp_valid  (dld_rsp_valid),
      .dld_rsp_data   (dld_rsp_data),
      .dext_valid     (dext_valid),
      .dext_ready     (dext_ready),
      .dext_slot      (dext_slot),
      .dext_block     (dext_block),
      .dext_data      (dext_data),
      .ddec_valid     (ddec_valid),
      .ddec_ready     (ddec_ready),
      .ddec_store     (ddec_store),
      .ddec_block     (ddec_block),
      .ddec_data      (ddec_data)
  );

  // Buffer side: random ready and in-order load responses after a random latency
  int ready_load_pct = 75;
  int ready_ext_pct = 70;
  int ready_dec_pct = 80;
  int latency_min = 2;
  int latency_spread = 3;
  int expect_slot = 0;
  int expect_store = 0;
  int pending_block[$];
  longint pending_due[$];
  longint last_due = 0;
  int ext_seen[`WP_NB_MAX];
  int dec_seen[`WP_NB_MAX];
  int port_errors = 0;
  bit [`WP_BLK_LLR_W-1:0] block_data;

  always @(posedge clk) begin
    dld_ready     <= ($urandom_range(99) < ready_load_pct);
    dext_ready    <= ($urandom_range(99) < ready_ext_pct);
    ddec_ready    <= ($urandom_range(99) < ready_dec_pct);
    dld_rsp_valid <= 1'b0;
    if (!rst_n || dp_flush) begin
      pending_block.delete();
      pending_due.delete();
    end else begin
      if (dld_valid && dld_ready) begin
        longint due;
        due = cycle + latency_min + $urandom_range(latency_spread);
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        if (dld_slot != expect_slot[`WP_SLOT_W-1:0]) port_errors++;
        pending_block.push_back(dld_block);
        pending_due.push_back(due);
      end
      if (pending_block.size() != 0 && pending_due[0] <= cycle) begin
        tb_llr_block(pending_block[0], block_data);
        dld_rsp_valid <= 1'b1;
        dld_rsp_data  <= block_data;
        void'(pending_block.pop_front());
        void'(pending_due.pop_front());
      end
      if (dext_valid && dext_ready) begin
        if (dext_slot != expect_slot[`WP_SLOT_W-1:0]) port_errors++;
        tb_store_ext(dext_block, dext_data);
        ext_seen[dext_block]++;
      end
      if (ddec_valid && ddec_ready) begin
        if (ddec_store != expect_store[`WP_STORE_W-1:0]) port_errors++;
        tb_store_hard(ddec_block, ddec_data);
        dec_seen[ddec_block]++;
      end
    end
  end

  // Cycles spent in each decoder phase
  longint phase_cycles[6];

  always @(posedge clk) begin
    if (u_dut.state_reg != 3'd0) phase_cycles[u_dut.state_reg]++;
  end

  // Iteration decisions taken after a stop request
  int decisions_after_stop = 0;

  always @(posedge clk) begin
    if (dec_stop && u_dut.decide) decisions_after_stop++;
  end

  // Interlock stall breakdown
  longint stall_full = 0;
  longint stall_scoreboard = 0;
  longint stall_layer_end = 0;
  longint stall_iteration = 0;

  always @(posedge clk) begin
    if (u_dut.st_iter && u_dut.head_valid && !u_dut.issue_iter) begin
      if (u_dut.head_pending) stall_scoreboard++;
      else if (u_dut.hold_layer_end) stall_layer_end++;
      else if (u_dut.hold_iteration) stall_iteration++;
      else if (u_dut.buffer_full) stall_full++;
    end
  end

  // Bookkeeping
  int tests_passed = 0;
  int tests_failed = 0;
  int checks_failed;
  int checks_passed;
  int code_h[string];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("tb_ldpc:   check failed: %s", what);
    end
  endtask

  task automatic finish_test(input string name, input longint started);
    if (checks_passed + checks_failed == 0) begin
      checks_failed++;
      $display("tb_ldpc:   the test ran no check");
    end
    if (checks_failed == 0) begin
      tests_passed++;
      $display("TEST %s PASS (%0d checks, %0d cycles)", name, checks_passed, cycle - started);
    end else begin
      tests_failed++;
      $display("TEST %s FAIL (%0d of %0d checks failed)", name, checks_failed,
               checks_failed + checks_passed);
    end
  endtask

  // Table bus writes
  task automatic table_write(input bit bank, input int addr, input int data,
                             input bit [`WP_TSEL_W-1:0] sel = `WP_TSEL_EDGE);
    @(posedge clk);
    tbl_wr_valid <= 1'b1;
    tbl_wr_sel   <= sel;
    tbl_wr_bank  <= bank;
    tbl_wr_addr  <= addr[`WP_TADDR_W-1:0];
    tbl_wr_data  <= data;
    @(posedge clk);
    tbl_wr_valid <= 1'b0;
  endtask

  task automatic load_code(input string name, input bit bank);
    int h = code_h[name];
    int edges = tb_code_info(h, 0);
    $display("tb_ldpc: loading %s (%0d edges) into edge bank %0d", name, edges, bank);
    for (int i = 0; i < edges; i++) table_write(bank, i, tb_code_word(h, i));
    table_write(bank, 'h3FF, tb_code_word(h, -1));
  endtask

  function automatic bit [`WP_BIND_W-1:0] make_bind(input int h, input bit bank, input int pper,
                                                    input int coded, input int lbud);
    bit [`WP_BIND_W-1:0] record = '0;
    record[`WP_B_SIZE4K_BIT] = (coded > D_512);
    record[`WP_B_NB_LSB+:`WP_NB_W] = tb_code_info(h, 1);
    record[`WP_B_MB_LSB+:`WP_MB_W] = tb_code_info(h, 2);
    record[`WP_B_PPER_LSB+:`WP_B_PPER_W] = pper;
    record[`WP_B_EBANK_BIT] = bank;
    record[`WP_B_CODED_LSB+:`WP_B_CODED_W] = coded;
    record[`WP_B_LBUD_LSB+:`WP_B_LBUD_W] = lbud;
    record[`WP_B_GBUD_LSB+:`WP_B_GBUD_W] = 3'd4;
    return record;
  endfunction

  // One decode as seen from the scheduler
  typedef struct {
    int h;
    bit bank;
    int pper;
    int coded;
    int lbud;
    int slot;
    int store;
    int stop_at;
  } decode_t;

  typedef struct {
    bit     done;
    int     conv;
    int     iters;
    int     unsat;
    int     stalls;
    int     iter_cycles;
    longint cycles;
  } result_t;

  // Forget the outputs and counts of the previous decode
  task automatic clear_counts(input decode_t d);
    expect_slot  = d.slot;
    expect_store = d.store;
    for (int b = 0; b < `WP_NB_MAX; b++) begin
      ext_seen[b] = 0;
      dec_seen[b] = 0;
    end
    foreach (phase_cycles[i]) phase_cycles[i] = 0;
    stall_scoreboard = 0;
    stall_layer_end  = 0;
    stall_iteration  = 0;
    stall_full       = 0;
    tb_clear_design();
  endtask

  task automatic start_decode(input decode_t d);
    clear_counts(d);
    dec_slot        <= d.slot[`WP_SLOT_W-1:0];
    dec_store       <= d.store[`WP_STORE_W-1:0];
    dec_bind        <= make_bind(d.h, d.bank, d.pper, d.coded, d.lbud);
    dec_start_valid <= 1'b1;
    do @(posedge clk); while (!dec_start_ready);
    dec_start_valid <= 1'b0;
  endtask

  task automatic wait_done(input decode_t d, input longint started, output result_t r);
    longint limit = started + DECODE_LIMIT;
    r.done = 1'b0;
    while (cycle < limit) begin
      @(posedge clk);
      if (d.stop_at >= 0 && cycle - started >= d.stop_at) dec_stop <= 1'b1;
      if (dec_done_valid) begin
        r.done        = 1'b1;
        r.conv        = dec_done_conv;
        r.iters       = dec_done_iters;
        r.unsat       = dec_done_unsat;
        r.stalls      = dec_done_stalls;
        r.iter_cycles = dec_iter_cycles;
        r.cycles      = cycle - started;
        break;
      end
    end
    dec_stop <= 1'b0;
  endtask

  // Compare a finished decode with the model
  task automatic check_decode(input string name, input decode_t d, input result_t r,
                              input int want_conv);
    int m_conv, m_iters, m_unsat, m_free_iters, m_free_unsat, nb, mb, bad, missing;
    real per_layer;
    nb = tb_code_info(d.h, 1);
    mb = tb_code_info(d.h, 2);
    check(r.done, $sformatf("%s: decode finished within %0d cycles", name, DECODE_LIMIT));
    if (!r.done) return;

    void'(tb_model(d.h, d.pper, d.coded, d.lbud, -1, m_free_iters, m_free_unsat));
    if (d.stop_at >= 0 && r.iters < m_free_iters) begin
      check(r.iters >= 1, "a cut decode runs at least one local iteration");
      m_conv = tb_model(d.h, d.pper, d.coded, d.lbud, r.iters, m_iters, m_unsat);
    end else begin
      m_conv = tb_model(d.h, d.pper, d.coded, d.lbud, -1, m_iters, m_unsat);
    end
    if (want_conv >= 0)
      check(m_conv == want_conv, $sformatf(
            "model outcome is the one the case is meant to cover (%0d)", want_conv));

    check(r.conv == m_conv, $sformatf("converged %0d, model %0d", r.conv, m_conv));
    check(r.iters == m_iters, $sformatf("iterations %0d, model %0d", r.iters, m_iters));
    check(r.unsat == m_unsat, $sformatf("unsatisfied %0d, model %0d", r.unsat, m_unsat));
    check(r.conv == (r.unsat == 0), $sformatf(
          "converged %0d exactly when the unsatisfied count %0d is zero", r.conv, r.unsat));
    missing = 0;
    for (int b = 0; b < nb; b++) missing += (ext_seen[b] != 1) + (dec_seen[b] != 1);
    check(missing == 0, $sformatf("every block written once on each port (%0d misses)", missing));
    bad = tb_compare(d.h);
    check(bad == 0, $sformatf("extrinsic and decisions match the model (%0d lanes differ)", bad));
    check(port_errors == 0, $sformatf("slot and store on the ports (%0d errors)", port_errors));
    port_errors = 0;

    per_layer   = (r.iters != 0) ? real'(r.stalls) / real'(r.iters * mb) : 0.0;
    $display(
        "tb_ldpc:   %s: stall causes %0d scoreboard, %0d layer end, %0d iteration decision, %0d buffer full",
        name, stall_scoreboard, stall_layer_end, stall_iteration, stall_full);
    $display("tb_ldpc:   %s: phases %0d load, %0d iterate, %0d drain, %0d syndrome, %0d final",
             name, phase_cycles[1], phase_cycles[2], phase_cycles[3], phase_cycles[4],
             phase_cycles[5]);
    $display(
        "tb_ldpc:   %s: conv %0d iters %0d unsat %0d (model %0d), %0d cycles, last iteration %0d cycles, %0d stalls (%.1f per layer)",
        name, r.conv, r.iters, r.unsat, m_unsat, r.cycles, r.iter_cycles, r.stalls, per_layer);
  endtask

  task automatic run_decode(input string name, input decode_t d, input int kind, input real sigma,
                            input real scale, input int want_conv, output result_t r);
    longint started;
    void'(tb_case(d.h, d.pper, d.coded, kind, sigma, scale));
    started = cycle;
    start_decode(d);
    wait_done(d, started, r);
    check_decode(name, d, r, want_conv);
    if (kind == KIND_CODEWORD)
      $display(
          "tb_ldpc:   %s: %0d bit errors at the input, %0d after the decode",
          name,
          tb_case_errors(
              d.h
          ),
          tb_model_errors(
              d.h
          )
      );
  endtask

  function automatic decode_t make_decode(input string code, input bit bank, input int pper,
                                          input int coded, input int lbud);
    decode_t d;
    d.h       = code_h[code];
    d.bank    = bank;
    d.pper    = pper;
    d.coded   = coded;
    d.lbud    = lbud;
    d.slot    = $urandom_range(3);
    d.store   = $urandom_range(5);
    d.stop_at = -1;
    return d;
  endfunction

  // Tests
  task automatic test_noiseless();
    result_t r;
    decode_t d;
    d = make_decode("code_4k", 1'b0, 11, D_4K, 5);
    run_decode("zero codeword 4k", d, KIND_ZERO, 0.0, 12.0, 1, r);
    check(r.iters == 1, "noiseless input stops after one iteration");
    d = make_decode("code_512", 1'b1, 3, D_512, 5);
    run_decode("zero codeword 512", d, KIND_ZERO, 0.0, 12.0, 1, r);
    check(r.iters == 1, "noiseless input stops after one iteration");
    for (int i = 0; i < 2; i++) begin
      d = make_decode("code_4k", 1'b0, (i == 0) ? 0 : 11, D_4K, 5);
      run_decode("random codeword 4k", d, KIND_CODEWORD, 0.0, 10.0, 1, r);
      check(r.iters == 1, "noiseless input stops after one iteration");
      d = make_decode("code_512", 1'b1, (i == 0) ? 0 : 3, D_512, 5);
      run_decode("random codeword 512", d, KIND_CODEWORD, 0.0, 10.0, 1, r);
      check(r.iters == 1, "noiseless input stops after one iteration");
    end
  endtask

  task automatic test_noisy(input string code, input bit bank, input int pper, input int coded,
                            input real sigma, input int count);
    result_t r;
    decode_t d;
    for (int i = 0; i < count; i++) begin
      d = make_decode(code, bank, pper, coded, 8);
      run_decode($sformatf("%s noisy %0d", code, i), d, KIND_CODEWORD, sigma, 6.0, 1, r);
    end
  endtask

  task automatic test_failing(input string code, input bit bank, input int pper, input int coded);
    result_t r;
    decode_t d;
    d = make_decode(code, bank, pper, coded, 5);
    run_decode($sformatf("%s heavy noise", code), d, KIND_CODEWORD, 1.3, 4.0, 0, r);
    check(r.iters == 5, "a failing decode uses its whole budget");
    d = make_decode(code, bank, pper, coded, 3);
    run_decode($sformatf("%s random LLRs", code), d, KIND_RANDOM, 0.0, 1.0, 0, r);
  endtask

  task automatic test_stop(input string code, input bit bank, input int pper, input int coded);
    result_t r;
    decode_t d;
    d = make_decode(code, bank, pper, coded, 12);
    d.stop_at = 600;
    decisions_after_stop = 0;
    run_decode($sformatf("%s stop request", code), d, KIND_CODEWORD, 1.3, 4.0, 0, r);
    check(r.iters < 12, "the stop request ends the decode before its budget");
    check(decisions_after_stop == 1, "the decode ends with the iteration in progress at the stop");
    d = make_decode(code, bank, pper, coded, 12);
    d.stop_at = 4;
    decisions_after_stop = 0;
    run_decode($sformatf("%s stop request during the load", code), d, KIND_CODEWORD, 1.3, 4.0, 0,
               r);
    check(r.iters == 1, "a stop request during the load ends the decode after one iteration");
    check(decisions_after_stop == 1, "the decode ends with its first iteration");
  endtask

  task automatic test_budget_zero();
    result_t r;
    decode_t d;
    d = make_decode("code_512", 1'b1, 3, D_512, 0);
    run_decode("code_512 zero budget", d, KIND_CODEWORD, 0.50, 6.0, -1, r);
    check(r.iters == 0, "a zero budget runs no iteration");
  endtask

  task automatic test_back_to_back();
    result_t r1, r2;
    decode_t d1, d2;
    longint started;
    void'(tb_case(code_h["code_4k"], 11, D_4K, KIND_CODEWORD, 0.40, 6.0));
    d1 = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    d2 = make_decode("code_4k", 1'b0, 11, D_4K, 2);
    d2.slot = (d1.slot + 1) % 4;
    started = cycle;
    start_decode(d1);
    // Offer the second start at once so that it is taken the cycle the first finishes
    dec_slot        <= d2.slot[`WP_SLOT_W-1:0];
    dec_store       <= d2.store[`WP_STORE_W-1:0];
    dec_bind        <= make_bind(d2.h, d2.bank, d2.pper, d2.coded, d2.lbud);
    dec_start_valid <= 1'b1;
    wait_done(d1, started, r1);
    check_decode("back-to-back first", d1, r1, -1);
    check(dec_start_ready && dec_start_valid,
          "second start is taken in the cycle of the done pulse");
    @(posedge clk);
    dec_start_valid <= 1'b0;
    clear_counts(d2);
    started = cycle;
    wait_done(d2, started, r2);
    check_decode("back-to-back second", d2, r2, -1);
  endtask

  task automatic test_abort(input bit use_reset);
    result_t r;
    decode_t d;
    longint  started;
    int      done_seen;
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    void'(tb_case(d.h, d.pper, d.coded, KIND_CODEWORD, 0.40, 6.0));
    start_decode(d);
    repeat (400 + $urandom_range(200)) @(posedge clk);
    if (use_reset) rst_n <= 1'b0;
    else dp_flush <= 1'b1;
    repeat (use_reset ? 3 : 1) @(posedge clk);
    rst_n    <= 1'b1;
    dp_flush <= 1'b0;

    // Start the next decode in the first cycle after the abort, with the edge lists kept
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    void'(tb_case(d.h, d.pper, d.coded, KIND_CODEWORD, 0.50, 6.0));
    started = cycle;
    start_decode(d);
    check(cycle - started == 1, "the start is taken in the first cycle after the abort");
    done_seen = 0;
    wait_done(d, started, r);
    done_seen += r.done;
    repeat (50) begin
      @(posedge clk);
      done_seen += dec_done_valid;
    end
    check(done_seen == 1, "the aborted decode gives no done pulse");
    check_decode(use_reset ? "decode after reset" : "decode after flush", d, r, 1);
  endtask

  // Global iteration budget: five local iterations with ideal buffer ports
  task automatic test_budget(input string code, input bit bank, input int pper, input int coded);
    result_t r;
    decode_t d;
    int saved_load = ready_load_pct, saved_ext = ready_ext_pct, saved_dec = ready_dec_pct;
    int saved_spread = latency_spread;
    ready_load_pct = 100;
    ready_ext_pct = 100;
    ready_dec_pct = 100;
    latency_spread = 0;
    d = make_decode(code, bank, pper, coded, 5);
    run_decode($sformatf("%s global, five local iterations", code), d, KIND_CODEWORD, 1.3, 4.0, 0,
               r);
    check(r.iters == 5, "the budget decode runs five local iterations");
    $display("tb_ldpc:   %s: one global with five local iterations takes %0d cycles", code,
             r.cycles);
    d = make_decode(code, bank, pper, coded, 8);
    run_decode($sformatf("%s global, converging", code), d, KIND_CODEWORD, 0.36, 6.0, 1, r);
    $display("tb_ldpc:   %s: one converging global with %0d local iterations takes %0d cycles",
             code, r.iters, r.cycles);
    ready_load_pct = saved_load;
    ready_ext_pct  = saved_ext;
    ready_dec_pct  = saved_dec;
    latency_spread = saved_spread;
  endtask

  // A sector with a run of media bits erased to LLR 0
  task automatic run_erased(input string name, input decode_t d, input real sigma,
                            input real scale, input int first, input int count,
                            input int want_conv, output result_t r);
    longint started;
    int erased;
    void'(tb_case(d.h, d.pper, d.coded, KIND_CODEWORD, sigma, scale));
    erased  = tb_erase(d.h, first, count);
    started = cycle;
    start_decode(d);
    wait_done(d, started, r);
    check_decode(name, d, r, want_conv);
    $display("tb_ldpc:   %s: %0d bits erased from media bit %0d, %0d bit errors after the decode",
             name, erased, first, tb_model_errors(d.h));
  endtask

  // Erased sectors: a zero APP value satisfies no row
  task automatic test_erasure();
    result_t r;
    decode_t d;
    int bits;

    // Erase the whole sector, or all of it but its first bits
    d = make_decode("code_4k", 1'b0, 11, D_4K, 5);
    bits = tb_code_info(d.h, 1) * `WP_Z;
    run_erased("4k wholly erased", d, 0.0, 10.0, 0, bits, 0, r);
    check(r.unsat > 0, "a wholly erased 4k sector leaves unsatisfied rows");
    d = make_decode("code_512", 1'b1, 3, D_512, 5);
    bits = tb_code_info(d.h, 1) * `WP_Z;
    run_erased("512 wholly erased", d, 0.0, 10.0, 0, bits, 0, r);
    check(r.unsat > 0, "a wholly erased 512 sector leaves unsatisfied rows");
    d = make_decode("code_512", 1'b1, 3, D_512, 5);
    run_erased("512 erased from bit 8", d, 0.0, 10.0, 8, bits, 0, r);
    check(r.unsat > 0, "a 512 sector erased from bit 8 leaves unsatisfied rows");
    d = make_decode("code_4k", 1'b0, 11, D_4K, 5);
    bits = tb_code_info(d.h, 1) * `WP_Z;
    run_erased("4k erased from bit 64", d, 0.40, 6.0, 64, bits, 0, r);
    check(r.unsat > 0, "a 4k sector erased from bit 64 leaves unsatisfied rows");

    // Erase a burst inside a noisy sector, which the decode recovers
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_erased("4k burst of 400 erased", d, 0.40, 6.0, 12000, 400, 1, r);
    check(tb_model_errors(d.h) == 0, "the 4k burst decodes to the written codeword");
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_erased("512 burst of 200 erased", d, 0.40, 6.0, 2500, 200, 1, r);
    check(tb_model_errors(d.h) == 0, "the 512 burst decodes to the written codeword");
  endtask

  // Noisy 512-byte sectors that converge only after a write-back of a late
  // iteration has left an APP value at zero. A decoder that lets such an
  // iteration converge stops two iterations early on either seed.
  task automatic test_zero_write();
    result_t r;
    decode_t d;
    int seeds[2] = '{83, 1343};
    foreach (seeds[i]) begin
      tb_seed(seeds[i]);
      d = make_decode("code_512", 1'b1, 3, D_512, 15);
      run_decode($sformatf("512 noisy, seed %0d", seeds[i]), d, KIND_CODEWORD, 0.60, 6.0, 1, r);
    end
  endtask

  // Codes at the edge limits, other layouts and pad positions
  task automatic test_layouts();
    result_t r;
    decode_t d;
    d = make_decode("code_dense", 1'b1, 0, 88 * 384, 4);
    run_decode("dense code, random LLRs", d, KIND_RANDOM, 0.0, 1.0, -1, r);
    d = make_decode("code_dense", 1'b1, 7, 30000, 6);
    run_decode("dense code, noisy", d, KIND_CODEWORD, 0.30, 6.0, -1, r);
    d = make_decode("code_mtr", 1'b0, 2, 5000, 6);
    run_decode("mtr code, parity every 2", d, KIND_CODEWORD, 0.45, 6.0, -1, r);
    d = make_decode("code_mtr", 1'b0, 5, 16 * 384, 6);
    run_decode("mtr code, no pad", d, KIND_CODEWORD, 0.45, 6.0, -1, r);
    d = make_decode("code_mtr", 1'b0, 0, 1000, 6);
    run_decode("mtr code, mostly pad", d, KIND_RANDOM, 0.0, 1.0, -1, r);
    d = make_decode("code_mtr", 1'b0, 100, 6143, 6);
    run_decode("mtr code, period beyond the code", d, KIND_CODEWORD, 0.45, 6.0, -1, r);
  endtask

  // A slow buffer: long load latency and rare ready
  task automatic test_slow_buffer();
    result_t r;
    decode_t d;
    int saved_load = ready_load_pct, saved_ext = ready_ext_pct, saved_dec = ready_dec_pct;
    int saved_min = latency_min, saved_spread = latency_spread;
    ready_load_pct = 30;
    ready_ext_pct  = 20;
    ready_dec_pct  = 35;
    latency_min    = 6;
    latency_spread = 12;
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_decode("4k slow buffer", d, KIND_CODEWORD, 0.40, 6.0, 1, r);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_decode("512 slow buffer", d, KIND_CODEWORD, 1.3, 4.0, 0, r);
    ready_load_pct = 100;
    ready_ext_pct  = 100;
    ready_dec_pct  = 100;
    latency_min    = 6;
    latency_spread = 0;
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_decode("4k load latency six", d, KIND_CODEWORD, 0.40, 6.0, 1, r);
    ready_load_pct = saved_load;
    ready_ext_pct  = saved_ext;
    ready_dec_pct  = saved_dec;
    latency_min    = saved_min;
    latency_spread = saved_spread;
  endtask

  // Load the other bank while a decode runs on one
  task automatic test_bank_load();
    result_t r;
    decode_t d;
    longint  started;
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    void'(tb_case(d.h, d.pper, d.coded, KIND_CODEWORD, 0.40, 6.0));
    started = cycle;
    start_decode(d);
    fork
      begin
        load_code("code_mtr", 1'b1);
        // Codebook and branch-table writes must leave both edge lists alone
        for (int i = 0; i < 64; i++) begin
          table_write(i[0], i, $urandom(), `WP_TSEL_CODEBOOK);
          table_write(i[0], i % 20, $urandom(), `WP_TSEL_BRANCH);
        end
      end
      wait_done(d, started, r);
    join
    check_decode("4k decode during a bank load", d, r, 1);
    d = make_decode("code_mtr", 1'b1, 2, 5000, 6);
    run_decode("mtr code from the new bank", d, KIND_CODEWORD, 0.45, 6.0, -1, r);
  endtask

  // Edge lists that break the code rules
  function automatic int edge_word(input int column, input int shift, input bit layer_end);
    return (int'(layer_end) << `WP_TEDGE_END_BIT) | (column << `WP_TEDGE_COL_LSB) |
        (shift << `WP_TEDGE_SHIFT_LSB);
  endfunction

  function automatic int word_column(input int word);
    return (word >> `WP_TEDGE_COL_LSB) & ((1 << `WP_EDGE_COL_W) - 1);
  endfunction

  function automatic bit word_end(input int word);
    return word[`WP_TEDGE_END_BIT];
  endfunction

  // Entries of a test code up to and including its given layer end
  task automatic code_words(input string name, input int layers, ref int words[$]);
    int h = code_h[name];
    int ends = 0;
    words.delete();
    for (int i = 0; i < tb_code_info(h, 0) && ends < layers; i++) begin
      words.push_back(tb_code_word(h, i));
      ends += word_end(words[i]);
    end
  endtask

  task automatic load_words(input string name, input bit bank, input int words[$]);
    $display("tb_ldpc: loading %0d entries derived from %s into edge bank %0d", words.size(), name,
             bank);
    foreach (words[i]) table_write(bank, i, words[i]);
    table_write(bank, 'h3FF, tb_code_word(code_h[name], -1));
  endtask

  // A decode ended by a list error gives the outputs of a decode with no local iteration
  task automatic run_list_error(input string name, input decode_t d, output result_t r);
    longint started;
    int m_iters, m_unsat, missing, bad;
    void'(tb_case(d.h, d.pper, d.coded, KIND_CODEWORD, 0.45, 6.0));
    started = cycle;
    start_decode(d);
    wait_done(d, started, r);
    check(r.done, $sformatf("%s: decode finished within %0d cycles", name, DECODE_LIMIT));
    if (!r.done) return;
    void'(tb_model(d.h, d.pper, d.coded, 0, -1, m_iters, m_unsat));
    check(r.conv == 0, $sformatf("%s: converged %0d, expected 0", name, r.conv));
    check(r.iters == 0, $sformatf("%s: iterations %0d, expected 0", name, r.iters));
    check(r.unsat == UNSAT_LIST_ERROR, $sformatf(
          "%s: unsatisfied %0d, expected the list error value %0d", name, r.unsat,
          UNSAT_LIST_ERROR));
    missing = 0;
    for (int b = 0; b < tb_code_info(d.h, 1); b++)
      missing += (ext_seen[b] != 1) + (dec_seen[b] != 1);
    check(missing == 0, $sformatf("%s: every block written once on each port (%0d misses)", name,
                                  missing));
    bad = tb_compare(d.h);
    check(bad == 0, $sformatf(
          "%s: outputs match the model's decode with no local iteration (%0d lanes differ)", name,
          bad));
    check(port_errors == 0, $sformatf("slot and store on the ports (%0d errors)", port_errors));
    port_errors = 0;
    $display("tb_ldpc:   %s: conv %0d iters %0d unsat %0d, %0d cycles (%0d load, %0d iterate, %0d syndrome, %0d final)",
             name, r.conv, r.iters, r.unsat, r.cycles, phase_cycles[1], phase_cycles[2],
             phase_cycles[4], phase_cycles[5]);
  endtask

  // Lists with fewer layers than MB, over the rest of an older list
  task automatic test_list_short();
    result_t r;
    decode_t d;
    int words[$];

    // The rest of the bank still holds the same code
    code_words("code_512", 2, words);
    load_words("code_512", 1'b1, words);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_list_error("512 list of two layers for MB 4", d, r);
    d = make_decode("code_512", 1'b1, 3, D_512, 0);
    run_list_error("512 list of two layers, zero budget", d, r);

    // The rest of the bank holds a 4 KiB list with columns beyond NB
    code_words("code_512", 3, words);
    load_words("code_512", 1'b0, words);
    d = make_decode("code_512", 1'b0, 3, D_512, 8);
    run_list_error("512 list of three layers over a 4k list", d, r);

    // Reset starts with the last entry write on the bus, over the rest of the full 4k list
    code_words("code_4k", 6, words);
    for (int i = 0; i + 1 < words.size(); i++) table_write(1'b0, i, words[i]);
    @(posedge clk);
    tbl_wr_valid <= 1'b1;
    tbl_wr_sel   <= `WP_TSEL_EDGE;
    tbl_wr_bank  <= 1'b0;
    tbl_wr_addr  <= `WP_TADDR_W'(words.size() - 1);
    tbl_wr_data  <= words[words.size()-1];
    rst_n        <= 1'b0;
    @(posedge clk);
    tbl_wr_valid <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_list_error("4k list of six layers, reset at its last write", d, r);

    // The full lists decode again
    load_code("code_4k", 1'b0);
    load_code("code_512", 1'b1);
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_decode("4k decode after list errors", d, KIND_CODEWORD, 0.40, 6.0, 1, r);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_decode("512 decode after list errors", d, KIND_CODEWORD, 0.50, 6.0, 1, r);
  endtask

  // Columns at or beyond NB
  task automatic test_list_column();
    result_t r;
    decode_t d;
    int words[$];

    code_words("code_512", 4, words);
    words[20] = edge_word(16, 5, word_end(words[20]));
    load_words("code_512", 1'b1, words);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_list_error("512 list naming column 16 for NB 16", d, r);

    code_words("code_4k", 8, words);
    words[words.size() - 1] = edge_word(100, 7, 1'b1);
    load_words("code_4k", 1'b0, words);
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_list_error("4k list naming column 100 in its last entry", d, r);

    load_code("code_4k", 1'b0);
    load_code("code_512", 1'b1);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_decode("512 decode after column errors", d, KIND_CODEWORD, 0.50, 6.0, 1, r);
  endtask

  // Layers that break the code rules
  task automatic test_list_layers();
    result_t r;
    decode_t d;
    int words[$];
    int first_end;

    // A column twice in the second layer
    code_words("code_512", 4, words);
    first_end = 0;
    while (!word_end(words[first_end])) first_end++;
    words[first_end + 3] = edge_word(word_column(words[first_end + 1]), 9,
                                     word_end(words[first_end + 3]));
    load_words("code_512", 1'b1, words);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_list_error("512 list with a column twice in a layer", d, r);

    // A layer of one edge
    code_words("code_512", 4, words);
    words[0] = edge_word(word_column(words[0]), 0, 1'b1);
    load_words("code_512", 1'b1, words);
    d = make_decode("code_512", 1'b1, 3, D_512, 8);
    run_list_error("512 list with a layer of one edge", d, r);

    // A first layer of 65 edges
    words.delete();
    for (int i = 0; i < 65; i++) words.push_back(edge_word(i, (i * 37) % 384, i == 64));
    load_words("code_4k", 1'b0, words);
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_list_error("4k list with a layer of 65 edges", d, r);

    load_code("code_4k", 1'b0);
    load_code("code_512", 1'b1);
    d = make_decode("code_4k", 1'b0, 11, D_4K, 8);
    run_decode("4k decode after layer errors", d, KIND_CODEWORD, 0.40, 6.0, 1, r);
  endtask

  // A sector with erased bursts, each given by its first media bit and its length
  task automatic run_bursts(input string name, input decode_t d, input int kind, input real sigma,
                            input real scale, input int first[$], input int count[$],
                            input int want_conv, output result_t r);
    longint started;
    int erased = 0;
    check(tb_case(d.h, d.pper, d.coded, kind, sigma, scale) == 0, $sformatf(
          "%s: the sector is built", name));
    foreach (first[i]) erased += tb_erase(d.h, first[i], count[i]);
    started = cycle;
    start_decode(d);
    wait_done(d, started, r);
    check_decode(name, d, r, want_conv);
    $display("tb_ldpc:   %s: %0d bits erased in %0d bursts, %0d bit errors after the decode", name,
             erased, first.size(), tb_model_errors(d.h));
  endtask

  // Lists that name no edge in one systematic column, bound with the code's own NB and MB
  task automatic test_uncovered_column();
    result_t r;
    decode_t d, second;
    longint started;
    int h, column, covered, parity;
    int none[$];

    // Noiseless 512-byte sectors, column 5 partly erased or intact
    load_code("code_512_no5", 1'b1);
    h       = code_h["code_512_no5"];
    column  = tb_column_bit(h, 3, 5);
    covered = tb_column_bit(h, 3, 6);
    parity  = tb_column_bit(h, 3, 13);
    d       = make_decode("code_512_no5", 1'b1, 3, D_512, 8);
    run_bursts("512 without column 5, 100 of its bits erased", d, KIND_CODEWORD, 0.0, 10.0,
               '{column + 50}, '{100}, 0, r);
    check(r.iters == 1, "the stop rule ends the noiseless decode after one iteration");
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 8);
    run_bursts("512 without column 5, noiseless", d, KIND_CODEWORD, 0.0, 10.0, none, none, 1, r);
    check(r.iters == 1, "noiseless input stops after one iteration");
    check(tb_model_errors(h) == 0, "the noiseless sector decodes to the written codeword");

    // Noisy, with bursts in the uncovered column, a covered column and across a parity block
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 8);
    run_bursts("512 without column 5, noisy with three bursts", d, KIND_CODEWORD, 0.40, 6.0,
               '{column + 200, covered + 10, parity - 40}, '{60, 150, 80}, 0, r);

    // Zero budget, so that the syndrome pass and the final pass give the count
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 0);
    run_bursts("512 without column 5, zero budget, column erased", d, KIND_CODEWORD, 0.0, 10.0,
               '{column}, '{`WP_Z}, 0, r);
    check(r.iters == 0, "a zero budget runs no iteration");
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 0);
    run_bursts("512 without column 5, zero budget, noisy, column partly erased", d, KIND_CODEWORD,
               0.40, 6.0, '{column + 300}, '{20}, 0, r);

    // A stop request cuts a noisy decode with the column partly erased
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 12);
    d.stop_at = 300;
    run_bursts("512 without column 5, stop request, column partly erased", d, KIND_CODEWORD, 1.3,
               4.0, '{column + 120}, '{8}, 0, r);
    check(r.iters < 12, "the stop request ends the decode before its budget");

    // Back to back, the second start taken with the done pulse of a decode that counted the column
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 8);
    second = make_decode("code_512_no5", 1'b1, 3, D_512, 8);
    second.slot = (d.slot + 1) % 4;
    check(tb_case(h, d.pper, d.coded, KIND_CODEWORD, 0.0, 10.0) == 0, "the first sector is built");
    void'(tb_erase(h, column + 10, 5));
    started = cycle;
    start_decode(d);
    dec_slot        <= second.slot[`WP_SLOT_W-1:0];
    dec_store       <= second.store[`WP_STORE_W-1:0];
    dec_bind        <= make_bind(second.h, second.bank, second.pper, second.coded, second.lbud);
    dec_start_valid <= 1'b1;
    wait_done(d, started, r);
    check_decode("512 without column 5, back to back, first with 5 bits erased", d, r, 0);
    check(dec_start_ready && dec_start_valid,
          "second start is taken in the cycle of the done pulse");

    // Replace the LLRs before the second decode's first load response
    check(tb_case(h, second.pper, second.coded, KIND_CODEWORD, 0.0, 10.0) == 0,
          "the second sector is built");
    @(posedge clk);
    dec_start_valid <= 1'b0;
    clear_counts(second);
    started = cycle;
    wait_done(second, started, r);
    check_decode("512 without column 5, back to back, second intact", second, r, 1);

    // Erasures in a covered column alone
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 8);
    run_bursts("512 without column 5, covered column 6 erased", d, KIND_CODEWORD, 0.0, 10.0,
               '{covered}, '{`WP_Z}, 1, r);
    check(tb_model_errors(h) == 0, "the erased covered column decodes to the written codeword");
    d = make_decode("code_512_no5", 1'b1, 3, D_512, 0);
    run_bursts("512 without column 5, zero budget, covered column 6 erased", d, KIND_CODEWORD, 0.0,
               10.0, '{covered}, '{`WP_Z}, 0, r);

    // A 4 KiB list without column 40
    load_code("code_4k_no40", 1'b0);
    h = code_h["code_4k_no40"];
    column = tb_column_bit(h, 11, 40);
    d = make_decode("code_4k_no40", 1'b0, 11, D_4K, 8);
    run_bursts("4k without column 40, noisy, 30 of its bits erased", d, KIND_CODEWORD, 0.40, 6.0,
               '{column + 7, 12000}, '{30, 300}, 0, r);
    d = make_decode("code_4k_no40", 1'b0, 11, D_4K, 8);
    run_bursts("4k without column 40, noiseless", d, KIND_CODEWORD, 0.0, 10.0, none, none, 1, r);
    check(tb_model_errors(h) == 0, "the noiseless sector decodes to the written codeword");

    load_code("code_4k", 1'b0);
    load_code("code_512", 1'b1);
  endtask

  // The 14-column list bound with NB 15 and 16, whose extra columns lie in no check row
  task automatic test_uncovered_nb();
    result_t r;
    decode_t d;
    int h, extra, other;
    int none[$];

    // NB 15, extra column 14 between systematic blocks
    load_code("code_nb14_at15", 1'b1);
    h     = code_h["code_nb14_at15"];
    extra = tb_column_bit(h, 3, 14);
    d     = make_decode("code_nb14_at15", 1'b1, 3, 12 * `WP_Z, 8);
    run_bursts("14 columns at NB 15, noiseless", d, KIND_CODEWORD, 0.0, 10.0, none, none, 1, r);
    check(tb_model_errors(h) == 0, "the noiseless sector decodes to the written codeword");
    d = make_decode("code_nb14_at15", 1'b1, 3, 12 * `WP_Z, 8);
    run_bursts("14 columns at NB 15, one zero LLR in column 14", d, KIND_CODEWORD, 0.0, 10.0,
               '{extra + 200}, '{1}, 0, r);
    check(r.iters == 1, "the stop rule ends the noiseless decode after one iteration");

    // NB 16, extra columns 14 and 15 last
    load_code("code_nb14_at16", 1'b1);
    h     = code_h["code_nb14_at16"];
    extra = tb_column_bit(h, 0, 14);
    other = tb_column_bit(h, 0, 15);
    d     = make_decode("code_nb14_at16", 1'b1, 0, 13 * `WP_Z, 8);
    run_bursts("14 columns at NB 16, noiseless", d, KIND_CODEWORD, 0.0, 10.0, none, none, 1, r);
    check(tb_model_errors(h) == 0, "the noiseless sector decodes to the written codeword");
    d = make_decode("code_nb14_at16", 1'b1, 0, 13 * `WP_Z, 8);
    run_bursts("14 columns at NB 16, noisy, bursts in both extra columns and column 3", d,
               KIND_CODEWORD, 0.30, 6.0, '{extra + 5, other + 300, 3 * `WP_Z + 100}, '{20, 40, 120},
               0, r);
    d = make_decode("code_nb14_at16", 1'b1, 0, 13 * `WP_Z, 0);
    run_bursts("14 columns at NB 16, zero budget, column 15 partly erased", d, KIND_CODEWORD, 0.0,
               10.0, '{other + 100}, '{50}, 0, r);

    // Zero codewords whose pad covers list columns 11 and 12
    d = make_decode("code_nb14_at16", 1'b1, 2, D_512, 8);
    run_bursts("14 columns at NB 16, pad over list columns, zero codeword", d, KIND_ZERO, 0.0, 12.0,
               none, none, 1, r);
    d = make_decode("code_nb14_at16", 1'b1, 2, D_512, 8);
    run_bursts("14 columns at NB 16, pad over list columns, column 14 erased", d, KIND_ZERO, 0.0,
               12.0, '{tb_column_bit(h, 2, 14)}, '{`WP_Z}, 0, r);

    load_code("code_512", 1'b1);
  endtask

  // Main sequence
  string  selection;
  int     case_seed;
  longint started;

  function automatic bit selected(input string name);
    return (selection == "all") || (selection == name);
  endfunction

  task automatic begin_test(input string title);
    checks_passed = 0;
    checks_failed = 0;
    started       = cycle;
    $display("tb_ldpc: %s", title);
  endtask

  task automatic check_codes();
    foreach (code_h[name]) begin
      if (code_h[name] < 0) begin
        $display("tb_ldpc: cannot load %s", name);
        $display("tb_ldpc: 0 passed, 1 failed");
        $fatal(1, "tb_ldpc: missing test code");
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", case_seed)) case_seed = 1;
    tb_seed(case_seed);
    $display("tb_ldpc: case seed %0d", case_seed);
    if (!$value$plusargs("test=%s", selection)) selection = "all";
    code_h["code_4k"]       = tb_code_load("tests/cases/code_4k.code");
    code_h["code_512"]      = tb_code_load("tests/cases/code_512.code");
    code_h["code_4k_bad"]   = tb_code_load("tests/cases/code_4k_bad.code");
    code_h["code_512_bad"]  = tb_code_load("tests/cases/code_512_bad.code");
    code_h["code_mtr"]      = tb_code_load("tests/cases/code_mtr.code");
    code_h["code_dense"]    = tb_code_dense(7);
    code_h["code_512_nb14"] = tb_code_load("tests/cases/code_512_nb14.code");
    check_codes();

    // Derive the codes with columns outside every check row
    code_h["code_512_no5"]   = tb_code_drop_column(code_h["code_512"], 5);
    code_h["code_4k_no40"]   = tb_code_drop_column(code_h["code_4k"], 40);
    code_h["code_nb14_at15"] = tb_code_widen(code_h["code_512_nb14"], 15);
    code_h["code_nb14_at16"] = tb_code_widen(code_h["code_512_nb14"], 16);
    check_codes();

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    load_code("code_4k", 1'b0);
    load_code("code_512", 1'b1);

    if (selected("noiseless")) begin
      begin_test("noiseless sectors");
      test_noiseless();
      finish_test("noiseless", started);
    end

    if (selected("noisy_converge")) begin
      begin_test("noisy sectors that converge");
      test_noisy("code_4k", 1'b0, 11, D_4K, 0.40, 4);
      test_noisy("code_512", 1'b1, 3, D_512, 0.50, 6);
      finish_test("noisy_converge", started);
    end

    if (selected("no_converge")) begin
      begin_test("sectors that do not converge");
      test_failing("code_4k", 1'b0, 11, D_4K);
      test_failing("code_512", 1'b1, 3, D_512);
      finish_test("no_converge", started);
    end

    if (selected("stop_request")) begin
      begin_test("stop request mid-decode");
      test_stop("code_4k", 1'b0, 11, D_4K);
      test_stop("code_512", 1'b1, 3, D_512);
      finish_test("stop_request", started);
    end

    if (selected("erasure")) begin
      begin_test("erased sectors");
      test_erasure();
      finish_test("erasure", started);
    end

    if (selected("zero_budget")) begin
      begin_test("zero local budget");
      test_budget_zero();
      finish_test("zero_budget", started);
    end

    if (selected("budget")) begin
      begin_test("cycle budget of one global iteration");
      test_budget("code_4k", 1'b0, 11, D_4K);
      test_budget("code_512", 1'b1, 3, D_512);
      finish_test("budget", started);
    end

    if (selected("back_to_back")) begin
      begin_test("back-to-back decodes");
      test_back_to_back();
      finish_test("back_to_back", started);
    end

    if (selected("abort")) begin
      begin_test("flush and reset mid-decode");
      test_abort(1'b0);
      test_abort(1'b1);
      finish_test("abort", started);
    end

    if (selected("layouts")) begin
      begin_test("dense code and other layouts");
      load_code("code_dense", 1'b1);
      load_code("code_mtr", 1'b0);
      test_layouts();
      load_code("code_4k", 1'b0);
      load_code("code_512", 1'b1);
      finish_test("layouts", started);
    end

    if (selected("slow_buffer")) begin
      begin_test("slow buffer ports");
      test_slow_buffer();
      finish_test("slow_buffer", started);
    end

    if (selected("bank_load")) begin
      begin_test("edge-list load during a decode");
      test_bank_load();
      load_code("code_512", 1'b1);
      finish_test("bank_load", started);
    end

    if (selected("bad_order")) begin
      begin_test("badly ordered codes");
      load_code("code_4k_bad", 1'b0);
      load_code("code_512_bad", 1'b1);
      test_noisy("code_4k_bad", 1'b0, 11, D_4K, 0.40, 2);
      test_noisy("code_512_bad", 1'b1, 3, D_512, 0.50, 2);
      finish_test("bad_order", started);
    end

    if (selected("list_short")) begin
      begin_test("edge lists with fewer layers than MB");
      test_list_short();
      finish_test("list_short", started);
    end

    if (selected("list_column")) begin
      begin_test("edge lists naming a column at or beyond NB");
      test_list_column();
      finish_test("list_column", started);
    end

    if (selected("list_layers")) begin
      begin_test("edge lists with a column twice, a one-edge layer or a 65-edge layer");
      test_list_layers();
      finish_test("list_layers", started);
    end

    if (selected("zero_write")) begin
      begin_test("write-back of a zero APP value late in a decode");
      test_zero_write();
      finish_test("zero_write", started);
    end

    if (selected("uncovered_column")) begin
      begin_test("lists without a systematic column");
      test_uncovered_column();
      finish_test("uncovered_column", started);
    end

    if (selected("uncovered_nb")) begin
      begin_test("zone NB beyond the columns of the list");
      test_uncovered_nb();
      finish_test("uncovered_nb", started);
    end

    $display("tb_ldpc: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_ldpc: failing tests");
    $finish;
  end

endmodule
