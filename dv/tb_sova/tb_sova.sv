// Detector unit bench
`timescale 1ps / 1ps
`include "wp_defs.vh"

module tb_sova;

  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function void tb_root(input string root);
  import "DPI-C" function int tb_case(
    input int  slot,
    input int  kind,
    input int  nb,
    input int  mb,
    input int  pper,
    input int  pmem,
    input int  pre_en,
    input int  first,
    input int  erase_bursts,
    input real sigma,
    input int  predictor
  );
  import "DPI-C" function int tb_bind_word(
    input int slot,
    input int i
  );
  import "DPI-C" function int tb_table_word(
    input int slot,
    input int pos
  );
  import "DPI-C" function int tb_table_bank(input int slot);
  import "DPI-C" function int tb_sample(
    input int slot,
    input int k
  );
  import "DPI-C" function int tb_ext(
    input int slot,
    input int k
  );
  import "DPI-C" function int tb_model_conflicts(input int slot);
  import "DPI-C" function void tb_result(
    input int slot,
    input int k,
    input int llr
  );
  import "DPI-C" function int tb_check(input int slot);
  import "DPI-C" function int tb_model_errors(input int slot);
  import "DPI-C" function int tb_model_violation(input int slot);
  import "DPI-C" function int tb_seam_search(
    input  int  slot,
    input  int  nb,
    input  int  pmem,
    input  real sigma,
    input  int  tries,
    output int  seam_bit
  );

  localparam int HALF_PERIOD_PS = 833;
  localparam int ENGINES = `WP_ENGINES;
  localparam int SLOTS = `WP_SLOTS;
  localparam int WORDS = `WP_CW_BITS_MAX / `WP_WORD_LEN;
  localparam int WORD_W = `WP_WORD_IDX_W + 1;
  localparam int KIND_NOISELESS = 0;
  localparam int KIND_NOISY = 1;
  localparam int KIND_MTR = 2;
  localparam int JOB_LIMIT = 60000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     passed = 0;
  int     failed = 0;

  always begin
    #(HALF_PERIOD_PS) clk = 1'b1;
    #(HALF_PERIOD_PS + 1) clk = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  logic                                    dp_flush = 1'b0;
  logic                                    tbl_wr_valid = 1'b0;
  logic [                  `WP_TSEL_W-1:0] tbl_wr_sel = '0;
  logic                                    tbl_wr_bank = 1'b0;
  logic [                 `WP_TADDR_W-1:0] tbl_wr_addr = '0;
  logic [                            31:0] tbl_wr_data = '0;
  logic                                    job_valid = 1'b0;
  logic                                    job_ready;
  logic [                  `WP_SLOT_W-1:0] job_slot = '0;
  logic [                `WP_TU_SEQ_W-1:0] job_seq = '0;
  logic                                    job_first = 1'b0;
  logic [                  `WP_BIND_W-1:0] job_bind = '0;
  logic [`WP_SLOTS*(`WP_WORD_IDX_W+1)-1:0] slot_words = '0;
  logic                                    res_active = 1'b0;
  logic [                  `WP_SLOT_W-1:0] res_slot = '0;
  logic [                            15:0] res_cycles = '0;
  logic                                    det_cancel = 1'b0;
  logic [                  `WP_SLOT_W-1:0] det_cancel_slot = '0;
  logic                                    det_cancel_done;
  logic                                    job_done_valid;
  logic [                  `WP_SLOT_W-1:0] job_done_slot;
  logic [                             3:0] det_lowrel_inc;
  logic [                 `WP_ENGINES-1:0] drd_valid;
  logic [                 `WP_ENGINES-1:0] drd_ready = '0;
  logic [      `WP_ENGINES*`WP_SLOT_W-1:0] drd_slot;
  logic [  `WP_ENGINES*`WP_WORD_IDX_W-1:0] drd_word;
  logic [                 `WP_ENGINES-1:0] drd_rsp_valid = '0;
  logic [     `WP_ENGINES*`WP_DWORD_W-1:0] drd_rsp_data = '0;
  logic [                 `WP_ENGINES-1:0] dwr_valid;
  logic [                 `WP_ENGINES-1:0] dwr_ready = '0;
  logic [      `WP_ENGINES*`WP_SLOT_W-1:0] dwr_slot;
  logic [  `WP_ENGINES*`WP_WORD_IDX_W-1:0] dwr_word;
  logic [     `WP_ENGINES*`WP_LWORD_W-1:0] dwr_data;

  wp_det u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dp_flush       (dp_flush),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr_sel     (tbl_wr_sel),
      .tbl_wr_bank    (tbl_wr_bank),
      .tbl_wr_addr    (tbl_wr_addr),
      .tbl_wr_data    (tbl_wr_data),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_slot       (job_slot),
      .job_seq        (job_seq),
      .job_first      (job_first),
      .job_bind       (job_bind),
      .slot_words     (slot_words),
      .res_active     (res_active),
      .res_slot       (res_slot),
      .res_cycles     (res_cycles),
      .det_cancel     (det_cancel),
      .det_cancel_slot(det_cancel_slot),
      .det_cancel_done(det_cancel_done),
      .job_done_valid (job_done_valid),
      .job_done_slot  (job_done_slot),
      .det_lowrel_inc (det_lowrel_inc),
      .drd_valid      (drd_valid),
      .drd_ready      (drd_ready),
      .drd_slot       (drd_slot),
      .drd_word       (drd_word),
      .drd_rsp_valid  (drd_rsp_valid),
      .drd_rsp_data   (drd_rsp_data),
      .dwr_valid      (dwr_valid),
      .dwr_ready      (dwr_ready),
      .dwr_slot       (dwr_slot),
      .dwr_word       (dwr_word),
      .dwr_data       (dwr_data)
  );

  // Sector buffer model
  logic [`WP_SWORD_W-1:0] sample_mem               [SLOTS] [WORDS];
  logic [`WP_LWORD_W-1:0] ext_mem                  [SLOTS] [WORDS];
  int                     words_written            [SLOTS];
  int                     words_total              [SLOTS];
  bit                     arriving                 [SLOTS];
  int                     read_ready_percent = 70;
  int                     write_ready_percent = 80;
  int                     writes_seen              [SLOTS];
  int                     reads_seen               [SLOTS];
  int                     lowrel_total = 0;
  int                     done_count               [SLOTS];
  int                     done_expected            [SLOTS];
  int                     cancel_done_count = 0;
  int                     write_hold = 0;
  int                     hold_left                [ENGINES];
  bit                     wr_pending               [ENGINES];
  int                     wr_pending_slot          [ENGINES];
  int                     cancel_slot = 0;
  int                     late_reports = 0;

  // Words arrive one every eight cycles while a slot is filling
  always @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (arriving[s] && words_written[s] < words_total[s] && cycle % 8 == 0) begin
        words_written[s] <= words_written[s] + 1;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_words[s*WORD_W+:WORD_W] = WORD_W'(words_written[s]);
    end
  end

  // Engine reads with random readiness and in-order responses after three to six cycles
  typedef struct {
    longint due;
    logic [`WP_DWORD_W-1:0] data;
  } response_t;

  response_t pending[ENGINES][$];

  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      drd_rsp_valid[e] <= 1'b0;
      if (pending[e].size() != 0 && pending[e][0].due <= cycle) begin
        drd_rsp_valid[e] <= 1'b1;
        drd_rsp_data[e*`WP_DWORD_W+:`WP_DWORD_W] <= pending[e][0].data;
        void'(pending[e].pop_front());
      end
      if (drd_valid[e] && drd_ready[e]) begin
        response_t r;
        int s;
        int w;
        s = int'(drd_slot[e*`WP_SLOT_W+:`WP_SLOT_W]);
        w = int'(drd_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]);
        reads_seen[s]++;
        if (w >= words_written[s]) begin
          $display("ERROR: engine %0d read slot %0d word %0d ahead of the writer", e, s, w);
          failed++;
        end
        r.due  = cycle + 3 + $urandom_range(0, 3);
        r.data = {ext_mem[s][w], sample_mem[s][w]};
        pending[e].push_back(r);
      end
      drd_ready[e] <= ($urandom_range(0, 99) < read_ready_percent);
      if (write_hold == 0) begin
        dwr_ready[e] <= ($urandom_range(0, 99) < write_ready_percent);
      end else if (dwr_valid[e] && dwr_ready[e]) begin
        dwr_ready[e] <= 1'b0;
        hold_left[e] <= write_hold;
      end else if (hold_left[e] > 1) begin
        dwr_ready[e] <= 1'b0;
        hold_left[e] <= hold_left[e] - 1;
      end else begin
        dwr_ready[e] <= 1'b1;
        hold_left[e] <= 0;
      end
    end
  end

  // Write each accepted word in the first later cycle with its ready high, as
  // the sector buffer does, and check that no report of its slot comes sooner
  always @(posedge clk) begin
    int late;
    int late_slot;
    late_slot = det_cancel_done ? cancel_slot : int'(job_done_slot);
    late = 0;
    for (int e = 0; e < ENGINES; e++) begin
      int s;
      s = int'(dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]);
      if ((job_done_valid || det_cancel_done) &&
          ((wr_pending[e] && !dwr_ready[e] && wr_pending_slot[e] == late_slot) ||
           (dwr_valid[e] && dwr_ready[e] && s == late_slot))) begin
        late++;
      end
      if (job_valid && job_ready &&
          ((wr_pending[e] && !dwr_ready[e] && wr_pending_slot[e] == int'(job_slot)) ||
           (dwr_valid[e] && dwr_ready[e] && s == int'(job_slot)))) begin
        late++;
      end
      if (!rst_n) begin
        wr_pending[e] <= 1'b0;
      end else if (dwr_valid[e] && dwr_ready[e]) begin
        wr_pending[e] <= 1'b1;
        wr_pending_slot[e] <= s;
      end else if (wr_pending[e] && dwr_ready[e]) begin
        wr_pending[e] <= 1'b0;
      end
    end
    if (rst_n && late != 0) begin
      $display("ERROR: slot %0d reported or taken with %0d words not yet written", late_slot, late);
      late_reports++;
    end
    if (det_cancel) cancel_slot <= int'(det_cancel_slot);
  end

  // Capture engine writes
  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (dwr_valid[e] && dwr_ready[e] && rst_n) begin
        int s;
        int w;
        s = int'(dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]);
        w = int'(dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]);
        for (int i = 0; i < `WP_WORD_LEN; i++) begin
          tb_result(s, w * `WP_WORD_LEN + i, int'(dwr_data[e*`WP_LWORD_W+6*i+:6]));
        end
        writes_seen[s]++;
      end
    end
    lowrel_total <= lowrel_total + int'(det_lowrel_inc);
    if (job_done_valid) done_count[job_done_slot]++;
    if (det_cancel_done) cancel_done_count++;
  end

  // Load one case into a slot and its branch table
  task automatic load_slot(input int slot, input int n, input bit arrive);
    int bank = tb_table_bank(slot);
    for (int w = 0; w < n / `WP_WORD_LEN; w++) begin
      for (int i = 0; i < `WP_WORD_LEN; i++) begin
        sample_mem[slot][w][9*i+:9] = 9'(tb_sample(slot, w * `WP_WORD_LEN + i));
        ext_mem[slot][w][6*i+:6]    = 6'(tb_ext(slot, w * `WP_WORD_LEN + i));
      end
    end
    words_total[slot]   = n / `WP_WORD_LEN;
    words_written[slot] = arrive ? 0 : n / `WP_WORD_LEN;
    arriving[slot]      = arrive;
    writes_seen[slot]   = 0;
    reads_seen[slot]    = 0;
    for (int p = 0; p < `WP_BT_POS; p++) begin
      @(posedge clk);
      tbl_wr_valid <= 1'b1;
      tbl_wr_sel   <= `WP_TSEL_BRANCH;
      tbl_wr_bank  <= bank[0];
      tbl_wr_addr  <= `WP_TADDR_W'(p);
      tbl_wr_data  <= tb_table_word(slot, p);
    end
    @(posedge clk);
    tbl_wr_valid <= 1'b0;
  endtask

  // Offer a job and hold it until accepted
  task automatic offer_job(input int slot, input int seq, input bit first);
    logic [`WP_BIND_W-1:0] bind_value;
    for (int i = 0; i < 9; i++) begin
      logic [31:0] word = 32'(tb_bind_word(slot, i));
      for (int b = 0; b < 32; b++) begin
        if (i * 32 + b < `WP_BIND_W) bind_value[i*32+b] = word[b];
      end
    end
    done_expected[slot] = done_count[slot] + 1;
    @(posedge clk);
    job_valid <= 1'b1;
    job_slot  <= `WP_SLOT_W'(slot);
    job_seq   <= `WP_TU_SEQ_W'(seq);
    job_first <= first;
    job_bind  <= bind_value;
    do @(posedge clk); while (!job_ready);
    job_valid <= 1'b0;
  endtask

  // Wait for the job of a slot to report
  task automatic wait_done(input int slot, output bit ok);
    int waited = 0;
    while (done_count[slot] < done_expected[slot] && waited < JOB_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    ok = (done_count[slot] == done_expected[slot]);
    if (!ok) $display("ERROR: job of slot %0d did not finish within %0d cycles", slot, JOB_LIMIT);
  endtask

  task automatic report(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
      $display("TEST %s PASS %s", name, detail);
    end else begin
      failed++;
      $display("TEST %s FAIL %s", name, detail);
    end
  endtask

  // Build, run and check one case in one slot
  task automatic run_case(input string name, input int slot, input int kind, input int nb,
                          input int mb, input int pper, input int pmem, input int pre_en,
                          input int first, input int bursts, input real sigma, input int predictor,
                          input bit arrive);
    int n;
    int bad;
    bit ok;
    longint started;
    $display("%s: slot %0d, nb %0d, mb %0d, pper %0d, pmem %0d, precoder %0d, first %0d", name,
             slot, nb, mb, pper, pmem, pre_en, first);
    n = tb_case(slot, kind, nb, mb, pper, pmem, pre_en, first, bursts, sigma, predictor);
    if (n < 0) begin
      report(name, 1'b0, "case could not be built");
      return;
    end
    load_slot(slot, n, arrive);
    started = cycle;
    offer_job(slot, slot, first[0]);
    wait_done(slot, ok);
    bad = ok ? tb_check(slot) : -1;
    report(name, ok && bad == 0 && writes_seen[slot] == n / `WP_WORD_LEN, $sformatf(
           "(%0d bits, %0d cycles, %0d mismatches, model decision errors %0d)",
           n,
           cycle - started,
           bad,
           tb_model_errors(
               slot
           )
           ));
  endtask

  initial begin
    bit ok;
    int bad;
    int seed;
    int seam_bit;
    int n;

    tb_root(".");
    tb_seed(7);
    for (int s = 0; s < SLOTS; s++) begin
      words_written[s] = 0;
      words_total[s]   = 0;
      arriving[s]      = 1'b0;
      done_count[s]    = 0;
      done_expected[s] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Noiseless input decodes exactly
    run_case("noiseless", 0, KIND_NOISELESS, 4, 1, 0, 32, 0, 1, 0, 0.0, 0, 1'b0);
    report("noiseless_decisions", tb_model_errors(0) == 0, "(model decisions equal the sent bits)");
    run_case("noiseless_precoder", 1, KIND_NOISELESS, 6, 2, 2, 16, 1, 1, 0, 0.0, 0, 1'b0);

    // Noise, prediction, erasures and a priori
    run_case("noisy_pmem24", 2, KIND_NOISY, 5, 1, 0, 24, 1, 0, 2, 4.0, 6, 1'b0);
    run_case("noisy_pmem64", 3, KIND_NOISY, 5, 1, 3, 64, 0, 0, 1, 5.0, 10, 1'b0);
    run_case("noisy_pmem16", 0, KIND_NOISY, 7, 2, 1, 16, 1, 1, 3, 6.0, 4, 1'b0);
    run_case("noisy_pmem40_arriving", 1, KIND_NOISY, 8, 1, 0, 40, 0, 1, 0, 3.0, 0, 1'b1);

    // MTR table with a parity block splitting the codeword stream
    run_case("mtr_parity_split", 2, KIND_MTR, 4, 1, 1, 24, 1, 1, 0, 5.0, 0, 1'b0);
    report("mtr_model_allowed", tb_model_violation(2) < 0, "(model decisions obey the table)");
    run_case("mtr_low_snr", 3, KIND_MTR, 6, 2, 2, 16, 1, 0, 1, 8.0, 5, 1'b0);
    report("mtr_low_snr_model_allowed", tb_model_violation(3) < 0,
           "(model decisions obey the table)");

    // Window seam case that independent windows get wrong
    seed = tb_seam_search(0, 4, 16, 9.0, 400, seam_bit);
    if (seed < 0) begin
      report("seam_case_found", 1'b0, "(no seed in 400 gave a forbidden joined seam)");
    end else begin
      $display("seam: seed %0d joins independent windows into a forbidden run at bit %0d", seed,
               seam_bit);
      n = 4 * `WP_Z;
      load_slot(0, n, 1'b0);
      offer_job(0, 40, 1'b1);
      wait_done(0, ok);
      bad = ok ? tb_check(0) : -1;
      report("seam_case", ok && bad == 0 && tb_model_violation(0) < 0, $sformatf(
             "(seam rule output matches the model with %0d mismatches and obeys the table)", bad));
    end

    // Several jobs sharing the engines, offered out of age order
    begin
      int sizes[3];
      int seqs[3];
      longint started;
      sizes   = '{12, 4, 9};
      seqs    = '{12, 10, 11};
      started = cycle;
      for (int s = 0; s < 3; s++) begin
        n = tb_case(s, KIND_NOISY, sizes[s], 1, 0, 32, s % 2, 1, 1, 4.0, 3);
        load_slot(s, n, s == 0);
      end
      offer_job(0, seqs[0], 1'b1);
      offer_job(1, seqs[1], 1'b1);
      offer_job(2, seqs[2], 1'b1);
      for (int s = 0; s < 3; s++) begin
        wait_done(s, ok);
        bad = ok ? tb_check(s) : -1;
        report($sformatf("concurrent_slot%0d", s), ok && bad == 0, $sformatf(
               "(%0d mismatches, all done after %0d cycles)", bad, cycle - started));
      end
    end

    // Reservation keeps newer windows out while the oldest sector decodes
    begin
      int reads_before;
      n = tb_case(1, KIND_NOISY, 4, 1, 0, 32, 0, 1, 0, 4.0, 0);
      load_slot(1, n, 1'b0);
      res_active <= 1'b1;
      res_slot   <= 2'd3;
      res_cycles <= 16'd200;
      offer_job(1, 20, 1'b1);
      repeat (2000) @(posedge clk);
      reads_before = reads_seen[1];
      report("reservation_holds", done_count[1] < done_expected[1] && reads_before == 0,
             "(no window of another slot started while the estimate exceeded res_cycles)");
      res_active <= 1'b0;
      wait_done(1, ok);
      bad = ok ? tb_check(1) : -1;
      report("reservation_release", ok && bad == 0, $sformatf("(%0d mismatches)", bad));
    end

    // Cancel a running job, then run another
    begin
      int cancels;
      int dones;
      cancels = cancel_done_count;
      dones = done_count[2];
      n = tb_case(2, KIND_NOISY, 16, 1, 0, 48, 1, 1, 0, 4.0, 0);
      load_slot(2, n, 1'b0);
      offer_job(2, 30, 1'b1);
      repeat (700) @(posedge clk);
      det_cancel      <= 1'b1;
      det_cancel_slot <= 2'd2;
      @(posedge clk);
      det_cancel <= 1'b0;
      repeat (3000) @(posedge clk);
      report("cancel", cancel_done_count == cancels + 1 && done_count[2] == dones, $sformatf(
             "(cancel done %0d, job done %0d)", cancel_done_count - cancels, done_count[2] - dones
             ));
      run_case("after_cancel", 2, KIND_NOISY, 4, 1, 0, 32, 0, 1, 0, 4.0, 0, 1'b0);
    end

    // Cancel of a slot with no job still reports
    begin
      int cancels;
      cancels = cancel_done_count;
      @(posedge clk);
      det_cancel      <= 1'b1;
      det_cancel_slot <= 2'd3;
      @(posedge clk);
      det_cancel <= 1'b0;
      repeat (10) @(posedge clk);
      report("cancel_idle", cancel_done_count == cancels + 1, "(one cancel done pulse)");
    end

    // Flush in mid-pass, then run another job
    begin
      int dones;
      dones = done_count[3];
      n = tb_case(3, KIND_NOISY, 8, 1, 0, 32, 0, 1, 0, 4.0, 0);
      load_slot(3, n, 1'b0);
      offer_job(3, 50, 1'b1);
      repeat (400) @(posedge clk);
      dp_flush <= 1'b1;
      @(posedge clk);
      dp_flush <= 1'b0;
      repeat (200) @(posedge clk);
      report("flush", done_count[3] == dones, "(no job done after the flush)");
      run_case("after_flush", 3, KIND_NOISY, 4, 1, 0, 20, 1, 0, 1, 4.0, 2, 1'b0);
    end

    // Full 4 KiB pass with an always-ready buffer against the dispatch budget
    begin
      longint started;
      read_ready_percent = 100;
      write_ready_percent = 100;
      n = tb_case(0, KIND_NOISY, 96, 8, 11, 64, 1, 0, 0, 4.0, 4);
      load_slot(0, n, 1'b0);
      started = cycle;
      offer_job(0, 60, 1'b0);
      wait_done(0, ok);
      bad = ok ? tb_check(0) : -1;
      $display("pass: 4 KiB pass of 72 windows took %0d cycles against a budget of about 5700",
               cycle - started);
      report("pass_4k", ok && bad == 0 && (cycle - started) <= 5900, $sformatf(
             "(%0d cycles, %0d mismatches)", cycle - started, bad));
      read_ready_percent  = 70;
      write_ready_percent = 80;
    end

    // Slow buffer writes: each word waits eight cycles, so a pass may end
    // before its last word is written and its report must wait for it
    begin
      int lates;
      lates = late_reports;
      read_ready_percent = 100;
      write_hold = 8;
      run_case("slow_writes", 1, KIND_NOISY, 8, 1, 0, 24, 0, 1, 0, 4.0, 2, 1'b0);
      n = tb_case(2, KIND_NOISY, 8, 1, 0, 32, 1, 1, 0, 4.0, 0);
      load_slot(2, n, 1'b0);
      offer_job(2, 70, 1'b1);
      repeat (300) @(posedge clk);
      det_cancel      <= 1'b1;
      det_cancel_slot <= 2'd2;
      @(posedge clk);
      det_cancel <= 1'b0;
      repeat (400) @(posedge clk);
      run_case("slow_writes_after_cancel", 2, KIND_NOISY, 4, 1, 0, 32, 0, 1, 0, 4.0, 0, 1'b0);
      report("slow_writes_order", late_reports == 0, $sformatf(
             "(%0d reports or jobs of a slot with a word not yet written, in this case %0d)",
             late_reports, late_reports - lates));
      write_hold = 0;
      read_ready_percent = 70;
    end

    // Later passes whose window 1 found its seam state invalid under the unmasked seam rule
    tb_seed(2597);
    run_case("seam_later_noisy", 1, KIND_NOISY, 12, 1, 0, 16, 1, 0, 0, 9.0, 4, 1'b0);
    report("seam_later_noisy_model", tb_model_conflicts(1) == 0,
           $sformatf("(model seam conflicts %0d)", tb_model_conflicts(1)));
    tb_seed(2184);
    run_case("seam_later_mtr", 2, KIND_MTR, 12, 1, 0, 24, 1, 0, 0, 10.0, 4, 1'b0);
    report("seam_later_mtr_model", tb_model_conflicts(2) == 0 && tb_model_violation(2) < 0,
           $sformatf("(model seam conflicts %0d, first forbidden step %0d)",
                     tb_model_conflicts(2), tb_model_violation(2)));

    $display("lowrel: %0d low-reliability LLRs counted", lowrel_total);
    report("lowrel_counted", lowrel_total > 0, "(the low-reliability count moved)");

    $display("tb_sova: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_sova: failures");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd2000000 * 64'd1667);
    $display("ERROR: watchdog expired");
    $display("tb_sova: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_sova: watchdog");
  end

endmodule
