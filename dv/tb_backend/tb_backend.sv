// Back-end testbench after the framer
`include "wp_defs.vh"

module tb_backend;
  import tb_backend_pkg::*;

  localparam int HALF_PERIOD_PS = 833;
  localparam int RESET_CYCLES = 16;
  localparam int NE = `WP_ENGINES;
  localparam int LEADIN_CYCLES = 40;
  localparam int DONE_DELAY = 3;
  localparam int GATE_LOW_CYCLES = 32;
  localparam real BEATS_PER_CYCLE = 11.0 / 12.0;
  localparam int SECTOR_CYCLES_512 = 1726;
  localparam int SECTOR_CYCLES_4K = 10105;
  localparam int CUT_LEAD_WINDOW = 16;

  logic clk = 1'b0;
  tb_backend_if bus (.clk(clk));

  // Clock at 600 MHz
  always begin
    #(HALF_PERIOD_PS) clk = 1'b1;
    #(HALF_PERIOD_PS + 1) clk = 1'b0;
  end

  always @(posedge clk) bus.cycle <= bus.cycle + 1;

  wp_top u_top (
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
      .s_axis_tdata (64'h0),
      .s_axis_tlast (1'b0),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(bus.s_axis_tready),
      .wphy_pull    (1'b0),
      .wphy_valid   (bus.wphy_valid),
      .wphy_nrz     (bus.wphy_nrz),
      .wphy_precomp (bus.wphy_precomp),
      .s_apb_psel   (bus.psel),
      .s_apb_penable(bus.penable),
      .s_apb_pwrite (bus.pwrite),
      .s_apb_paddr  (bus.paddr),
      .s_apb_pwdata (bus.pwdata),
      .s_apb_pstrb  (bus.pstrb),
      .s_apb_pprot  (3'b000),
      .s_apb_prdata (bus.prdata),
      .s_apb_pready (bus.pready),
      .s_apb_pslverr(bus.pslverr),
      .irq          (bus.irq)
  );

  // Framer outputs, driven by the bench in place of the front end
  logic                      fe_beat_valid_drive;
  logic [    `WP_BEAT_W-1:0] fe_beat_data_drive;
  logic [     `WP_LANES-1:0] fe_beat_erase_drive;
  logic [`WP_BEAT_IDX_W-1:0] fe_beat_index_drive;
  logic                      fe_beat_last_drive;
  logic                      fe_done_valid_drive;
  logic [   `WP_FE_ST_W-1:0] fe_done_status_drive;
  logic                      fe_done_backup_drive;
  logic                      fe_done_ta_drive;
  logic [               3:0] fe_sync_err_drive;
  logic                      fe_lead_drive;

  initial begin
    force u_top.fe_beat_valid = fe_beat_valid_drive;
    force u_top.fe_beat_data = fe_beat_data_drive;
    force u_top.fe_beat_erase = fe_beat_erase_drive;
    force u_top.fe_beat_index = fe_beat_index_drive;
    force u_top.fe_beat_last = fe_beat_last_drive;
    force u_top.fe_done_valid = fe_done_valid_drive;
    force u_top.fe_done_status = fe_done_status_drive;
    force u_top.fe_done_backup = fe_done_backup_drive;
    force u_top.fe_done_ta = fe_done_ta_drive;
    force u_top.fe_sync_err = fe_sync_err_drive;
    force u_top.fe_lead = fe_lead_drive;
  end

  // Bench components
  mailbox #(tbb_packet) packets = new();
  tbb_apb apb;
  tbb_fw fw;
  tbb_sink sink;

  int tests_passed = 0;
  int tests_failed = 0;
  string failed_names[$];
  int next_sector_id = 0;
  int data_seed = 0;
  int code_nb[2] = '{0, 0};

  // Sectors waiting to be sent, sent in gate order, and finished
  tbb_sector plan[$];
  longint plan_rise[$];
  tbb_sector gated[$];
  tbb_sector done[$];
  tbb_sector by_seq[256];
  int unsigned gate_count = 0;
  bit framer_busy = 0;
  bit framer_abort = 0;

  // Events seen inside the core
  longint lead_cycles[$];
  longint cut_cycles[$];
  int cut_seqs[$];
  bit [7:0] slot_seq[`WP_SLOTS];
  int slot_pass[`WP_SLOTS];
  bit [7:0] decode_seq;
  bit decoding = 0;
  bit dec_stop_seen = 0;
  longint decoder_busy_cycles = 0;
  longint llr_words = 0;

  // Clear the bench's record of the core
  function automatic void clear_records();
    plan.delete();
    plan_rise.delete();
    gated.delete();
    done.delete();
    foreach (by_seq[i]) by_seq[i] = null;
    gate_count = 0;
    lead_cycles.delete();
    cut_cycles.delete();
    cut_seqs.delete();
    foreach (slot_pass[i]) slot_pass[i] = 0;
    decoding = 0;
    dec_stop_seen = 0;
    decoder_busy_cycles = 0;
    llr_words = 0;
  endfunction

  // Drive the framer outputs idle
  task automatic framer_idle();
    fe_beat_valid_drive <= 1'b0;
    fe_beat_data_drive <= '0;
    fe_beat_erase_drive <= '0;
    fe_beat_index_drive <= '0;
    fe_beat_last_drive <= 1'b0;
    fe_done_valid_drive <= 1'b0;
    fe_done_status_drive <= '0;
    fe_done_backup_drive <= 1'b0;
    fe_done_ta_drive <= 1'b0;
    fe_sync_err_drive <= '0;
    fe_lead_drive <= 1'b0;
  endtask

  // Record a read-gate rising edge as the core will see it
  function automatic void gate_edge(tbb_sector sector);
    sector.gate_index = int'(gate_count);
    sector.seq = 8'(gate_count);
    sector.gate_cycle = bus.cycle;
    by_seq[sector.seq] = sector;
    gate_count++;
    gated.push_back(sector);
    if (verbose)
      $display(
          "tb_backend:   gate %0d up for %s at cycle %0d",
          sector.gate_index,
          sector.name,
          sector.gate_cycle
      );
  endfunction

  // Gate period of a sector at 2.2 Gb/s, longer where the codeword needs it
  function automatic int sector_period(tbb_zone zone);
    int nominal = zone.size4k ? SECTOR_CYCLES_4K : SECTOR_CYCLES_512;
    int needed = LEADIN_CYCLES + int'($ceil(
        real'(zone.codeword_bits() / `WP_LANES) / BEATS_PER_CYCLE
    )) + 10;
    return (needed > nominal) ? needed : nominal;
  endfunction

  // Send one sector as the formatter and framer would
  task automatic send_one(tbb_sector sector, longint rise_at);
    int  total_beats = sector.zone.codeword_bits() / `WP_LANES;
    int  period = sector_period(sector.zone);
    int  beats = (sector.kind == KIND_TRUNC) ? sector.truncate_beats : total_beats;
    int  lead_beat = (sector.zone.codeword_bits() - sector.zone.lead) / `WP_LANES;
    int  beat = 0;
    int  fall_after = period - GATE_LOW_CYCLES;
    int  elapsed = 0;
    real credit = 0.0;

    while (bus.cycle < rise_at) begin
      @(negedge clk);
      if (framer_abort) return;
    end
    bus.rgate <= 1'b1;
    gate_edge(sector);

    // Lead-in while the preamble and marks pass
    repeat (LEADIN_CYCLES) begin
      @(negedge clk);
      elapsed++;
      if (framer_abort) return;
    end
    if (sector.kind == KIND_NOSYNC) beats = 0;

    // Codeword beats at the zone rate
    while (beat < beats) begin
      credit += BEATS_PER_CYCLE;
      framer_idle();
      if (credit >= 1.0) begin
        credit -= 1.0;
        fe_beat_valid_drive <= 1'b1;
        fe_beat_data_drive  <= tbb_beat_data(sector.id, beat);
        fe_beat_erase_drive <= 4'(tbb_beat_erase(sector.id, beat));
        fe_beat_index_drive <= `WP_BEAT_IDX_W'(beat);
        fe_beat_last_drive  <= (beat == total_beats - 1);
        if (beat == lead_beat) begin
          fe_lead_drive <= 1'b1;
          sector.lead_cycle = bus.cycle;
        end
        if (beat == 0) sector.first_beat_cycle = bus.cycle;
        beat++;
      end
      if (elapsed >= fall_after || (sector.kind == KIND_TRUNC && beat >= beats)) bus.rgate <= 1'b0;
      @(negedge clk);
      elapsed++;
      if (framer_abort) return;
    end
    framer_idle();
    bus.rgate <= 1'b0;

    // Report the sector end
    repeat (DONE_DELAY) begin
      @(negedge clk);
      elapsed++;
      if (framer_abort) return;
    end
    fe_done_valid_drive <= 1'b1;
    fe_done_status_drive <= (sector.kind == KIND_NOSYNC) ? `WP_FE_ST_NOSYNC :
        (sector.kind == KIND_TRUNC) ? `WP_FE_ST_TRUNC : `WP_FE_ST_OK;
    fe_done_backup_drive <= sector.id[0] & (sector.kind == KIND_CODEWORD);
    fe_done_ta_drive <= 1'b0;
    fe_sync_err_drive <= 4'(sector.id % 3);
    sector.done_cycle = bus.cycle;
    @(negedge clk);
    framer_idle();

    // Keep the gate low before the next sector
    while (elapsed < period - 1) begin
      @(negedge clk);
      elapsed++;
      if (framer_abort) return;
    end
  endtask

  task automatic framer_run();
    forever begin
      @(negedge clk);
      if (bus.rst_n !== 1'b1 || plan.size() == 0 || framer_abort) continue;
      framer_busy = 1;
      send_one(plan.pop_front(), plan_rise.pop_front());
      framer_busy = 0;
    end
  endtask

  // Store one accepted LLR word against its sector and pass
  function automatic void record_llr_word(int e);
    int slot = int'(u_top.dwr_slot[e*`WP_SLOT_W+:`WP_SLOT_W]);
    tbb_sector owner = by_seq[slot_seq[slot]];
    llr_words++;
    if (owner != null)
      tbb_dut_llr(owner.id, slot_pass[slot], int'(u_top.dwr_word[e*`WP_WORD_IDX_W+:`WP_WORD_IDX_W]),
                  u_top.dwr_data[e*`WP_LWORD_W+:`WP_LWORD_W]);
  endfunction

  // Watch the scheduler, detector and decoder ports
  always @(posedge clk) begin
    if (bus.rst_n === 1'b1) begin
      if (u_top.fe_lead === 1'b1) lead_cycles.push_back(bus.cycle);

      // Detector jobs and their LLR writes
      if (u_top.job_valid === 1'b1 && u_top.job_ready === 1'b1) begin
        slot_seq[u_top.job_slot] = u_top.job_seq;
        if (u_top.job_first === 1'b1) begin
          slot_pass[u_top.job_slot] = 1;
          if (by_seq[u_top.job_seq] != null) tbb_dut_clear(by_seq[u_top.job_seq].id);
        end else slot_pass[u_top.job_slot] = slot_pass[u_top.job_slot] + 1;
      end
      for (int e = 0; e < NE; e++) begin
        if (u_top.dwr_valid[e] === 1'b1 && u_top.dwr_ready[e] === 1'b1) begin
          record_llr_word(e);
        end
      end

      // Decodes and cut actions
      if (u_top.dec_start_valid === 1'b1 && u_top.dec_start_ready === 1'b1) begin
        decode_seq = slot_seq[u_top.dec_slot];
        decoding   = 1;
      end
      if (decoding) decoder_busy_cycles++;
      if (u_top.dec_done_valid === 1'b1) begin
        decoding = 0;
        if (by_seq[decode_seq] != null) by_seq[decode_seq].decode_done_cycles.push_back(bus.cycle);
      end
      if (u_top.det_cancel === 1'b1) begin
        cut_cycles.push_back(bus.cycle);
        cut_seqs.push_back(int'(slot_seq[u_top.det_cancel_slot]));
        if (by_seq[slot_seq[u_top.det_cancel_slot]] != null)
          by_seq[slot_seq[u_top.det_cancel_slot]].cut_cycle = bus.cycle;
      end
      if (u_top.dec_stop === 1'b1 && !dec_stop_seen) begin
        cut_cycles.push_back(bus.cycle);
        cut_seqs.push_back(int'(decode_seq));
        if (by_seq[decode_seq] != null) by_seq[decode_seq].cut_cycle = bus.cycle;
      end
      dec_stop_seen = (u_top.dec_stop === 1'b1);
    end
  end

  // Scoreboard: match each packet with the oldest gate that has none
  task automatic scoreboard_run();
    tbb_packet packet;
    forever begin
      packets.get(packet);
      if (gated.size() == 0) begin
        fail($sformatf(
             "packet of %0d beats with sequence %0d and no read gate to match",
             packet.data.size(),
             packet.user[$][`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W]
             ));
        continue;
      end
      begin
        tbb_sector sector = gated.pop_front();
        compare(sector, packet);
        done.push_back(sector);
      end
    end
  endtask

  function automatic void compare(tbb_sector sector, tbb_packet packet);
    logic [`WP_TUSER_W-1:0] user = packet.user[$];
    int outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    int bad_status = 0;
    sector.seen = 1;
    sector.status_seen = user;
    sector.first_cycle = packet.first_cycle;
    sector.last_cycle = packet.last_cycle;
    $display(
        "tb_backend:   packet %0d for %s: %0d beats, seq %0d, %s, G %0d L %0d unsat %0d%s%s%s%s",
        sector.gate_index, sector.name, packet.data.size(), user[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W],
        outcome_name(outcome), user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W],
        user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W], user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W],
        user[`WP_TU_CUT_BIT] ? " cut" : "", user[`WP_TU_BACKUP_BIT] ? " backup" : "",
        user[`WP_TU_RETRY_BIT] ? " retry" : "", user[`WP_TU_INVALID_BIT] ? " invalid" : "");

    // Length, order and constant status
    check_eq($sformatf("%s packet length", sector.name), packet.data.size(), sector.beats());
    check_eq($sformatf("%s sequence number", sector.name), user[`WP_TU_SEQ_LSB+:`WP_TU_SEQ_W],
             sector.seq);
    check_eq($sformatf("%s status bits 39:35", sector.name), user[39:35], 0);
    check(!$isunknown(user), $sformatf("%s status known", sector.name));
    foreach (packet.user[i])
    if ((packet.user[i] & ~TUSER_BEAT_MASK) !== (user & ~TUSER_BEAT_MASK)) bad_status++;
    check(bad_status == 0, $sformatf(
          "%s status equal on every beat (%0d beats differ)", sector.name, bad_status));
    check_eq($sformatf("%s retry bit", sector.name), user[`WP_TU_RETRY_BIT], sector.retried);
    if (sector.outcomes_allowed != 8'hFF)
      check(sector.outcomes_allowed[outcome], $sformatf(
            "%s outcome %s expected (mask %02h)",
            sector.name,
            outcome_name(
                outcome
            ),
            sector.outcomes_allowed
            ));

    // Zero-payload outcomes
    if (outcome == OUT_OVERRUN || outcome == OUT_NOSYNC || outcome == OUT_TRUNC) begin
      check_zero(sector, packet);
      if (outcome == OUT_NOSYNC) check_eq({sector.name, " no sync kind"}, sector.kind, KIND_NOSYNC);
      if (outcome == OUT_TRUNC) check_eq({sector.name, " truncated kind"}, sector.kind, KIND_TRUNC);
      if (outcome != OUT_OVERRUN)
        check_eq({sector.name, " backup bit of a sector without data"}, user[`WP_TU_BACKUP_BIT], 0);
      return;
    end
    if (outcome == OUT_FLUSHED) begin
      check_flushed(sector, packet);
      return;
    end
    if (sector.kind != KIND_CODEWORD) begin
      fail($sformatf(
           "%s: outcome %s for a sector without a codeword", sector.name, outcome_name(outcome)));
      return;
    end
    check_eq({sector.name, " backup bit"}, user[`WP_TU_BACKUP_BIT], sector.id[0]);
    if (sector.model_check) compare_model(sector, packet, packet.data.size());
  endfunction

  // Replay the sector with the reported counts and compare data, status and LLRs
  function automatic void compare_model(tbb_sector sector, tbb_packet packet, int data_beats);
    logic [`WP_TUSER_W-1:0] user = packet.user[$];
    int outcome = int'(user[`WP_TU_OUT_LSB+:`WP_OUT_W]);
    bit cut = user[`WP_TU_CUT_BIT];
    int glob = int'(user[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
    int loc = int'(user[`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
    int unsat = int'(user[`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W]);
    tbb_zone zone = sector.zone;
    tbb_zone tune = (sector.tune == null) ? zone : sector.tune;
    int budget = (tune.gbud == 0) ? 1 : tune.gbud;
    int words[9];
    int bad = 0;
    int result;
    int book = (sector.book_model >= 0) ? sector.book_model : (zone.bc_en ? bank_book[zone.bc_bank] : -1);

    if (outcome == OUT_FLUSHED) begin
      glob  = int'(packet.user[0][`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
      loc   = int'(packet.user[0][`WP_TU_LOC_LSB+:`WP_TU_LOC_W]);
      unsat = int'(packet.user[0][`WP_TU_UNSAT_LSB+:`WP_TU_UNSAT_W]);
      cut   = packet.user[0][`WP_TU_CUT_BIT];
    end

    // Counts the policy allows
    if (cut)
      check(glob <= budget, $sformatf("%s cut at G %0d within the budget", sector.name, glob));
    else if (outcome == OUT_NOCONV) begin
      check_eq({sector.name, " G of a failed sector equals GBUD"}, glob, budget);
      check_eq({sector.name, " L of a failed sector equals LBUD"}, loc, tune.lbud);
    end else if (outcome == OUT_GOOD)
      check(glob >= 1 && glob <= budget, {sector.name, " G in 1..GBUD"});
    if (cut && glob == 0) begin
      check_eq({sector.name, " outcome of a sector cut before a decode"}, outcome, OUT_NOCONV);
      check_zero(sector, packet);
    end

    // Replay with the reported counts
    zone.bind_words(words, tune);
    result = tbb_replay(
        sector.id,
        bank_code[zone.ebank],
        book,
        zone.bt_en ? bank_branch[zone.bt_bank] : -1,
        words,
        int'(zone.scr_en),
        int'(zone.scr_seed),
        tune.lbud,
        glob,
        loc
    );
    if (result < 0) begin
      fail($sformatf("%s: model replay refused the sector", sector.name));
      return;
    end
    if (glob > 0) begin
      check_eq({sector.name, " replay agrees with the reported G and L"}, tbb_expect_status(
               RS_MISMATCH), 0);
      check_eq({sector.name, " unsatisfied checks"}, unsat, tbb_expect_status(RS_UNSAT));
      if (outcome != OUT_FLUSHED)
        check_eq({sector.name, " outcome"}, outcome, tbb_expect_status(RS_CONVERGED
                 ) ? OUT_GOOD : OUT_NOCONV);
      if (!cut && outcome == OUT_GOOD)
        check(tbb_expect_status(RS_CONVERGED) == 1, {sector.name, " good sector converged"});
      check_eq({sector.name, " invalid-codeword flag"}, user[`WP_TU_INVALID_BIT],
               (tbb_expect_status(RS_INVALID) != 0) && data_beats == packet.data.size());
      for (int i = 0; i < data_beats; i++) begin
        logic [63:0] expected = 64'(tbb_expect_beat(i));
        if (packet.data[i] !== expected) begin
          if (bad < 3)
            $display(
                "tb_backend:     beat %0d: model %016h, device %016h", i, expected, packet.data[i]
            );
          bad++;
        end
      end
      check(bad == 0, $sformatf(
            "%s data match the model (%0d of %0d beats differ)", sector.name, bad, data_beats));
      if (sector.exact) begin
        bad = 0;
        for (int i = 0; i < packet.data.size(); i++) if (packet.data[i] !== sector.data[i]) bad++;
        check(bad == 0, $sformatf("%s returns the written data (%0d beats differ)", sector.name, bad
              ));
      end
    end
    compare_llr(sector, glob, cut);
  endfunction

  // Detector LLRs written to the buffer against the model's passes
  function automatic void compare_llr(tbb_sector sector, int glob, bit cut);
    int n = sector.zone.codeword_bits();
    for (int p = 1; p <= glob + 1 && p <= 8; p++) begin
      int seen;
      int first_bad;
      int bad = tbb_compare_llr(sector.id, p, seen, first_bad);
      if (p <= glob) begin
        check_eq($sformatf("%s pass %0d LLRs written", sector.name, p), seen, n);
        check(bad == 0, $sformatf(
              "%s pass %0d LLRs match the model (%0d of %0d differ, first at %0d)",
              sector.name,
              p,
              bad,
              seen,
              first_bad
              ));
      end else if (cut) begin
        check(bad == 0, $sformatf(
              "%s aborted pass %0d LLRs match the model (%0d of %0d differ)",
              sector.name,
              p,
              bad,
              seen
              ));
      end else begin
        check_eq($sformatf("%s no LLRs beyond the last global", sector.name), seen, 0);
      end
    end
  endfunction

  function automatic void check_zero(tbb_sector sector, tbb_packet packet);
    int bad = 0;
    logic [`WP_TUSER_W-1:0] user = packet.user[$];
    foreach (packet.data[i]) if (packet.data[i] !== 64'h0) bad++;
    check(bad == 0, $sformatf("%s zero payload (%0d beats nonzero)", sector.name, bad));
    check_eq($sformatf("%s G, L and unsatisfied zero", sector.name),
             user[`WP_TU_UNSAT_LSB+`WP_TU_UNSAT_W-1:`WP_TU_GLOB_LSB], 0);
  endfunction

  // A flushed packet carries data up to the flush and zeros after it
  function automatic void check_flushed(tbb_sector sector, tbb_packet packet);
    int first_flushed = -1;
    int bad = 0;
    foreach (packet.user[i])
    if (first_flushed < 0 && packet.user[i][`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_FLUSHED)
      first_flushed = i;
    for (int i = first_flushed; i < packet.data.size(); i++) if (packet.data[i] !== 64'h0) bad++;
    check(bad == 0, $sformatf(
          "%s zero data from the flush on (beat %0d, %0d nonzero)", sector.name, first_flushed, bad
          ));
    check_eq({sector.name, " TLAST beat outcome flushed"},
             packet.user[$][`WP_TU_OUT_LSB+:`WP_OUT_W], OUT_FLUSHED);
    if (first_flushed > 0 && sector.kind == KIND_CODEWORD && sector.model_check &&
        packet.user[0][`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W] != 0)
      compare_model(sector, packet, first_flushed);
    else if (first_flushed > 0) begin
      bad = 0;
      foreach (packet.data[i]) if (packet.data[i] !== 64'h0) bad++;
      check(bad == 0, $sformatf("%s zero payload of a sector without a decode", sector.name));
    end
  endfunction

  // Cut actions: each follows a lead point, with every working slot held, on the oldest sector
  function automatic void check_cuts(string what, output int cuts_in_decode,
                                     output int cuts_in_pass);
    cuts_in_decode = 0;
    cuts_in_pass   = 0;
    foreach (cut_cycles[i]) begin
      longint at = cut_cycles[i];
      tbb_sector target = by_seq[cut_seqs[i]];
      bit lead_before = 0;
      int holding = 0;
      tbb_sector oldest = null;
      foreach (lead_cycles[j])
      if (lead_cycles[j] <= at && at - lead_cycles[j] <= CUT_LEAD_WINDOW) lead_before = 1;
      check(lead_before, $sformatf("%s: cut at cycle %0d follows a lead point", what, at));
      foreach (done[k]) begin
        tbb_sector s = done[k];
        if (s.kind != KIND_CODEWORD || s.gate_cycle > at || !s.seen) continue;
        if (s.status_seen[`WP_TU_OUT_LSB+:`WP_OUT_W] == OUT_OVERRUN) continue;
        if (unfinished_at(s, at)) begin
          holding++;
          if (oldest == null && !s.status_seen[`WP_TU_RETRY_BIT] && !is_held(s)) oldest = s;
        end
      end
      check(holding >= `WP_SLOTS, $sformatf(
            "%s: %0d unfinished sectors hold slots at the cut of cycle %0d", what, holding, at));
      if (target != null) begin
        check(target.status_seen[`WP_TU_CUT_BIT] === 1'b1, $sformatf(
              "%s: %s carries the cut bit", what, target.name));
        check(oldest == target, $sformatf(
              "%s: cut at cycle %0d takes the oldest unfinished sector (%s, expected %s)",
              what,
              at,
              target.name,
              oldest == null ? "none" : oldest.name
              ));
        if (target.decode_done_cycles.size() > 0 && target.decode_done_cycles[$] > at)
          cuts_in_decode++;
        else cuts_in_pass++;
      end else fail($sformatf("%s: cut at cycle %0d names no known sector", what, at));
    end
    foreach (done[k])
    if (done[k].seen && done[k].status_seen[`WP_TU_CUT_BIT] === 1'b1)
      check(done[k].cut_cycle >= 0, $sformatf(
            "%s: %s with the cut bit had a cut action", what, done[k].name));
    $display("tb_backend:   %s: %0d cut actions, %0d in a decode, %0d in a detector pass", what,
             cut_cycles.size(), cuts_in_decode, cuts_in_pass);
  endfunction

  // Held sectors are recorded by the hold tests
  int held_ids[$];

  function automatic bit is_held(tbb_sector s);
    foreach (held_ids[i]) if (held_ids[i] == s.id) return 1;
    return 0;
  endfunction

  // A sector still holds its working slot at a cycle
  function automatic bit unfinished_at(tbb_sector s, longint at);
    int glob = int'(s.status_seen[`WP_TU_GLOB_LSB+:`WP_TU_GLOB_W]);
    if (s.first_beat_cycle < 0 || s.first_beat_cycle > at + 200) begin
      if (s.gate_cycle > at) return 0;
    end
    if (is_held(s)) return 1;
    if (s.cut_cycle >= 0) return s.cut_cycle >= at;
    if (glob == 0) return 0;
    if (s.decode_done_cycles.size() < glob) return 1;
    return s.decode_done_cycles[glob-1] >= at;
  endfunction

  // Build a sector of random data for a zone
  function automatic tbb_sector make_sector(tbb_zone zone, string name, real sigma = 0.0,
                                            int flips = 0, int book_h = -2);
    tbb_sector sector = new(name, zone, next_sector_id++);
    int bits;
    int book = (book_h == -2) ? (zone.bc_en ? bank_book[zone.bc_bank] : -1) : book_h;
    data_seed++;
    bits = tbb_sector_build(
        sector.id,
        bank_code[zone.ebank],
        book,
        zone.pper,
        int'(zone.size4k),
        int'(zone.scr_en),
        int'(zone.scr_seed),
        int'(zone.pre_en),
        zone.start,
        zone.target,
        sigma,
        flips,
        data_seed,
        data_seed * 7 + 3
    );
    if (bits != zone.codeword_bits())
      fail($sformatf("%s: the model could not build the sector", name));
    sector.data = new[zone.beats()];
    foreach (sector.data[i]) sector.data[i] = tbb_user_beat(sector.id, i);
    sector.exact = (sigma == 0.0 && flips == 0 && book_h == -2);
    return sector;
  endfunction

  // Queue a sector for the framer, its gate rising at a cycle or as soon as possible
  function automatic void send(tbb_sector sector, longint rise_at = 0);
    plan.push_back(sector);
    plan_rise.push_back(rise_at);
  endfunction

  // Wait until every gate has its packet
  task automatic drain(int max_cycles);
    int waited = 0;
    while ((plan.size() > 0 || framer_busy || gated.size() > 0) && waited < max_cycles) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    check(plan.size() == 0 && gated.size() == 0, $sformatf(
          "every read gate gave its packet within %0d cycles (%0d left)",
          max_cycles,
          plan.size() + gated.size()
          ));
  endtask

  task automatic wait_gates(int count, int max_cycles);
    int waited = 0;
    while (gate_count < count && waited < max_cycles) begin
      @(negedge clk);
      waited++;
    end
    check(gate_count >= count, $sformatf("read gate %0d raised", count - 1));
  endtask

  // Hold reset and clear the bench
  task automatic hard_reset(int cycles = RESET_CYCLES, bit access_after = 0);
    logic [31:0] data;
    bit error;
    bit done_flag;
    @(negedge clk);
    framer_abort = 1;
    bus.rst_n <= 1'b0;
    bus.rgate <= 1'b0;
    apb.idle();
    framer_idle();
    sink.stall_from = -1;
    sink.ready_percent = 80;
    sink.stop_after_beats = -1;
    repeat (cycles) @(negedge clk);
    framer_idle();
    bus.rgate <= 1'b0;
    clear_records();
    held_ids.delete();
    framer_abort = 0;
    while (packets.num() > 0) begin
      tbb_packet unused;
      void'(packets.try_get(unused));
    end
    bus.rst_n <= 1'b1;

    // Read ID with its setup phase in the first cycle after reset
    if (access_after) begin
      apb.access(1'b0, REG_ID, 32'h0, data, error, done_flag, 1'b1);
      check(done_flag && !error, "ID read in the first cycle after reset completes without error");
      check_eq("ID read in the first cycle after reset", data, ID_VALUE);
    end
  endtask

  // Zones of the test channel at 2.2 Gb/s
  function automatic tbb_zone zone_512(real sigma = 0.0);
    tbb_zone zone = new();
    zone.weight_for(sigma == 0.0 ? 10.0 : sigma);
    return zone;
  endfunction

  function automatic tbb_zone zone_4k(real sigma = 0.0);
    tbb_zone zone = zone_512(sigma);
    zone.size4k = 1;
    zone.nb = 96;
    zone.mb = 8;
    zone.coded = 32768;
    zone.lead = 2732;
    zone.ebank = 1;
    return zone;
  endfunction

  // Load a code file into an edge bank
  task automatic load_code(string path, int bank);
    logic [31:0] entries[$];
    int handle = wp_dpi_code_open(path);
    bit refused;
    if (handle < 0) begin
      fail($sformatf("cannot open code file %s", path));
      return;
    end
    for (int i = 0; i < wp_dpi_code_info(handle, 0); i++)
      entries.push_back(wp_dpi_code_word(handle, i));
    $display("tb_backend:   loading %s into edge bank %0d", path, bank);
    fw.load_table(TABLE_EDGE, bank, entries, wp_dpi_code_word(handle, -1), refused);
    check(!refused, $sformatf("load of %s into edge bank %0d", path, bank));
    bank_code[bank] = handle;
    code_nb[bank]   = wp_dpi_code_info(handle, 1);
  endtask

  task automatic load_codebook(string path, int bank);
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
    $display("tb_backend:   loading %s into codebook bank %0d", path, bank);
    fw.load_table(TABLE_CODEBOOK, bank, entries, 0, refused);
    check(!refused, $sformatf("load of %s into codebook bank %0d", path, bank));
    bank_book[bank] = handle;
  endtask

  task automatic load_branch(string path, int bank);
    logic [31:0] entries[$];
    int handle = wp_dpi_branch_open(path);
    bit refused;
    if (handle < 0) begin
      fail($sformatf("cannot open branch table %s", path));
      return;
    end
    for (int p = 0; p < wp_dpi_branch_word(handle, -1); p++)
      entries.push_back(wp_dpi_branch_word(handle, p));
    $display("tb_backend:   loading %s into branch bank %0d", path, bank);
    fw.load_table(TABLE_BRANCH, bank, entries, 0, refused);
    check(!refused, $sformatf("load of %s into branch bank %0d", path, bank));
    bank_branch[bank] = handle;
  endtask

  // Load both test codes once per reset
  task automatic load_codes();
    load_code("tests/cases/code_512.code", 0);
    load_code("tests/cases/code_4k.code", 1);
  endtask

  `include "tb_backend_tests.svh"

  // Run one test under the watchdog
  task automatic run_test(string name);
    bit known = 1;
    bit timed_out = 0;
    int limit = (name.len() > 5 && name.substr(0, 4) == "long_") ? 4_000_000 : 600_000;
    longint started;
    checks_passed = 0;
    checks_failed = 0;
    $display("tb_backend: test %s started (framer outputs driven by the bench)", name);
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

  // Start the components
  initial begin
    bus.cycle = 0;
    bus.rst_n = 1'b0;
    bus.rgate = 1'b0;
    bus.wgate = 1'b0;
    bus.adc_data = '0;
    bus.m_axis_tready = 1'b0;
    apb = new(bus);
    fw = new(apb);
    sink = new(bus, packets);
    apb.idle();
    framer_idle();
    fork
      framer_run();
      sink.run();
      scoreboard_run();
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
    $display("tb_backend: running %0d tests (%s)", list.size(), selection);
    foreach (list[i]) run_test(list[i]);
    foreach (failed_names[i]) $display("tb_backend: failed test %s", failed_names[i]);
    if (list.size() == 0) begin
      $display("tb_backend: no test selected");
      tests_failed++;
    end
    $display("tb_backend: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "tb_backend: failing tests");
    $finish;
  end

endmodule
