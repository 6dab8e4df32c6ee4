// Reset and mark-report tests

  localparam int RESET_CYCLES = 6;
  localparam int RESET_AT_BIT = 300;
  localparam int RESTART_LEAD = 4;
  localparam int DONE_WAIT = 700;
  localparam int PULSE_CYCLES = 6;
  localparam int PULSE_LEVEL = 24;
  localparam int ALL_ONES_MARK = 16'hFFFF;

  // Reset in mid-codeword, then a sector whose gate is high in the first cycle after reset
  task automatic test_reset_mid_sector(input string name, input int step);
    real period = real'(step) / 16384.0;
    real phase = 0.37;
    int bits[$];
    int code_first;
    int gate_on;
    int reset_at;
    int stop_at;
    int sample;
    int word;
    int done_in_reset = 0;
    int beats_in_reset = 0;
    int done_after = 0;
    int beats_after = 0;
    int status_after = -1;
    int backup_after = -1;
    int agree = 0;
    int judged = 0;
    bit in_reset = 0;
    string why = "";

    set_channel(0);
    set_cfg(step);

    // Sector A, cut by the reset in mid-codeword
    void'(tb_ch_open(7100, channel_kind, channel_density, period, 0.0, phase, NOISELESS));
    for (int i = 0; i < LEAD_BITS; i++) bits.push_back($urandom_range(0, 1));
    for (int i = 0; i < PRE_BITS; i++) bits.push_back((i % 4) < 2 ? 1 : 0);
    for (int i = 0; i < MARK_BITS; i++) bits.push_back((PRIMARY >> (15 - i)) & 1);
    for (int i = MARK_BITS; i < BAK_OFF; i++) bits.push_back(0);
    for (int i = 0; i < MARK_BITS; i++) bits.push_back((BACKUP >> (15 - i)) & 1);
    code_first = bits.size();
    for (int i = 0; i < CODE_BITS + TAIL_BITS; i++) bits.push_back($urandom_range(0, 1));
    foreach (bits[i]) void'(tb_ch_push(bits[i]));
    gate_on = int'($floor(((LEAD_BITS + GATE_BITS) * period - phase) / 4.0));
    reset_at = int'($floor(((code_first + RESET_AT_BIT) * period - phase) / 4.0));

    rst_n = 1'b0;
    rgate = 1'b0;
    adc_data = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    $display("tb_timing: %s sector A gate at cycle %0d, reset at cycle %0d for %0d cycles", name,
             gate_on, reset_at, RESET_CYCLES);

    for (int cycle = 0; cycle < reset_at + RESET_CYCLES; cycle++) begin
      #1;
      word = 0;
      for (int i = 0; i < 4; i++) begin
        sample = tb_ch_sample();
        word |= ((sample == -100) ? 0 : sample & 6'h3f) << (6 * i);
      end
      adc_data = word[23:0];
      rgate = (cycle >= gate_on);
      rst_n = (cycle < reset_at);
      #2;

      // Outputs shown from the cycle after the first reset edge on
      if (in_reset) begin
        if (fe_done_valid) done_in_reset++;
        if (fe_beat_valid) beats_in_reset++;
      end
      in_reset = !rst_n;
      @(posedge clk);
    end

    // Sector B: gate high in the first cycle after reset, over the first preamble period
    bits.delete();
    void'(tb_ch_open(7101, channel_kind, channel_density, period, 0.0, 0.0, NOISELESS));
    for (int i = 0; i < RESTART_LEAD + PRE_BITS; i++) bits.push_back((i % 4) < 2 ? 1 : 0);
    for (int i = 0; i < MARK_BITS; i++) bits.push_back((PRIMARY >> (15 - i)) & 1);
    for (int i = MARK_BITS; i < BAK_OFF; i++) bits.push_back(0);
    for (int i = 0; i < MARK_BITS; i++) bits.push_back((BACKUP >> (15 - i)) & 1);
    code_first = bits.size();
    for (int i = 0; i < CODE_BITS + TAIL_BITS; i++) bits.push_back($urandom_range(0, 1));
    foreach (bits[i]) void'(tb_ch_push(bits[i]));
    stop_at = int'($floor((code_first + CODE_BITS + 32) * period / 4.0));

    for (int cycle = 0; cycle < stop_at + DONE_WAIT; cycle++) begin
      #1;
      word = 0;
      for (int i = 0; i < 4; i++) begin
        sample = tb_ch_sample();
        word |= ((sample == -100) ? 0 : sample & 6'h3f) << (6 * i);
      end
      adc_data = word[23:0];
      rgate = (cycle < stop_at);
      rst_n = 1'b1;
      #2;

      // The first cycle after reset still shows the reset state
      if (cycle == 0) begin
        if (fe_done_valid) done_in_reset++;
        if (fe_beat_valid) beats_in_reset++;
      end else begin
        if (fe_done_valid) begin
          done_after++;
          status_after = int'(fe_done_status);
          backup_after = int'(fe_done_backup);
        end
        if (fe_beat_valid) begin
          beats_after++;
          for (int j = 0; j < 4; j++) begin
            int b = 4 * int'(fe_beat_index) + j;
            int ideal = 0;
            if (b >= 8 && b < CODE_BITS) begin
              for (int i = 0; i < 5; i++)
                ideal += target_taps[i] * (2 * bits[code_first+b-i] - 1);
              if (ideal >= 32 || ideal <= -32) begin
                judged++;
                if ((ideal > 0) == ($signed(fe_beat_data[8*j+:8]) > 0)) agree++;
              end
            end
          end
        end
      end
      @(posedge clk);
    end
    rgate = 1'b0;

    // Judge against the framer rules
    if (done_in_reset != 0 || beats_in_reset != 0)
      why = $sformatf("%0d done pulses and %0d beats shown during reset", done_in_reset,
                      beats_in_reset);
    else if (done_after != 1)
      why = $sformatf("%0d done pulses after reset for one gate rising edge", done_after);
    else if (status_after != 0 || backup_after != 0)
      why = $sformatf("status %0d backup %0d after reset", status_after, backup_after);
    else if (beats_after != NB * 96)
      why = $sformatf("%0d beats after reset, expected %0d", beats_after, NB * 96);
    else if (judged == 0 || real'(agree) < MATCH_MIN * real'(judged))
      why = $sformatf("codeword samples agree with the written bits in %0d of %0d", agree, judged);
    $display("tb_timing: %s reset shows %0d done pulses and %0d beats, after reset %0d done pulses status %0d, %0d beats, %0d of %0d samples agree",
             name, done_in_reset, beats_in_reset, done_after, status_after, beats_after, agree,
             judged);
    report(name, why == "", (why == "") ? "no output during reset, one ok sector after it" : why);
  endtask

  // A mark hit whose 16 tentative decisions all differ from the mark reports 15
  task automatic test_sync_err_all_mismatch(input string name, input int step);
    trial_t r;
    int gate_on = 40;
    int stop_at = 700;
    int hits = 0;

    // A zero target makes every reference zero and every decision 0, so the all-ones mark
    // hits where the equalized samples turn to exact zeros for 16 positions
    set_channel(0);
    set_cfg(step);
    fe_cfg[`WP_F_DC_SHIFT_LSB+:4] = 4'd0;
    fe_cfg[`WP_F_EQ_FREEZE_BIT] = 1'b1;
    for (int i = 0; i < 5; i++) fe_cfg[`WP_F_TARGET_LSB+6*i+:6] = 6'd0;
    fe_cfg[`WP_F_PRE_LEN_LSB+:8] = 8'd16;
    fe_cfg[`WP_F_SYNC_PRI_LSB+:16] = ALL_ONES_MARK[15:0];
    r = '{default: 0, first_mismatch: ""};
    void'(tb_fe_open());
    send_cfg_to_model();

    rst_n = 1'b0;
    rgate = 1'b0;
    adc_data = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < stop_at + 120; cycle++) begin
      int word;
      #1;
      word = 0;
      if (cycle >= gate_on && cycle < gate_on + PULSE_CYCLES)
        for (int i = 0; i < 4; i++) word |= ((i < 2 ? PULSE_LEVEL : -PULSE_LEVEL) & 6'h3f) << (6 * i);
      adc_data = word[23:0];
      rgate = (cycle >= gate_on) && (cycle < stop_at);
      void'(tb_fe_cycle(word, int'(rgate)));
      #2;

      // Compare the framer outputs with the model
      compare(r, "fe_beat_valid", int'(fe_beat_valid), tb_fe_out(24), cycle, word, rgate);
      if (fe_beat_valid)
        compare(r, "fe_beat_index", int'(fe_beat_index), tb_fe_out(30), cycle, word, rgate);
      compare(r, "fe_done_valid", int'(fe_done_valid), tb_fe_out(32), cycle, word, rgate);
      if (fe_done_valid) begin
        compare(r, "fe_done_status", int'(fe_done_status), tb_fe_out(33), cycle, word, rgate);
        compare(r, "fe_done_backup", int'(fe_done_backup), tb_fe_out(34), cycle, word, rgate);
        compare(r, "fe_sync_err", int'(fe_sync_err), tb_fe_out(36), cycle, word, rgate);
        if (!r.done) begin
          r.done     = 1;
          r.status   = int'(fe_done_status);
          r.backup   = fe_done_backup;
          r.sync_err = int'(fe_sync_err);
        end
        hits++;
      end
      @(posedge clk);
    end
    rgate = 1'b0;

    $display("tb_timing: %s %0d done pulses, status %0d backup %0d mismatches %0d, %0d model mismatches",
             name, hits, r.status, r.backup, r.sync_err, r.mismatches);
    report(name, hits == 1 && r.status == 0 && !r.backup && r.sync_err == 15 && r.mismatches == 0,
           (r.mismatches != 0) ? r.first_mismatch : $sformatf(
           "status %0d backup %0d, reported mismatches %0d, expected status 0 from the primary and 15",
           r.status,
           r.backup,
           r.sync_err
           ));
  endtask

  // Frequency acquisition from every starting phase
  localparam int ACQ_PHASES = 16;

  // Sweep the ADC phase over one bit in steps of 1/16 bit at +0.3% and -0.3% on the three zone
  // rates, so that the starting phase farthest from the ideal instant is met within 1/32 bit.
  // Every trial also runs against the model.
  task automatic test_freq_acquisition(input string name, input real snr);
    int steps[3] = '{17873, 26214, 43691};
    real offsets[2] = '{0.003, -0.003};
    int bad = 0;
    int trial = 0;
    real worst = 0.0;
    string worst_at = "";
    string why = "";
    set_channel(0);
    foreach (steps[s]) begin
      foreach (offsets[o]) begin
        for (int k = 0; k < ACQ_PHASES; k++) begin
          trial_t r;
          real phase = (real'(k) + 0.5) / real'(ACQ_PHASES) * real'(steps[s]) / 16384.0;
          run_trial(8000 + trial, steps[s], offsets[o], phase, snr, LOCK_DATA_BITS, 1, r);
          $display(
              "tb_timing: %s STEP %0d offset %0.4f phase %0.3f: mark phase error %0.3f, tracking error %0.3f bit, %0d model mismatches, sync %0s",
              name, steps[s], offsets[o], phase, r.worst_sync, r.worst_track, r.mismatches,
              first_opportunity(r) ? "first opportunity" : "missed");
          if (r.worst_sync > worst) begin
            worst = r.worst_sync;
            worst_at = $sformatf("STEP %0d offset %0.4f phase %0.3f", steps[s], offsets[o], phase);
          end
          if (r.hung || r.mismatches != 0 || !first_opportunity(r) || r.sync_count != MARK_BITS
              || r.worst_sync > SYNC_TOL_BITS || r.track_count == 0
              || r.worst_track > TRACK_TOL_BITS) begin
            if (bad == 0)
              why = (r.mismatches != 0) ? $sformatf(", first at %s", r.first_mismatch) :
                  $sformatf(", first failure STEP %0d offset %0.4f phase %0.3f", steps[s],
                            offsets[o], phase);
            bad++;
          end
          trial++;
        end
      end
    end
    report(name, bad == 0, $sformatf(
           "%0d of %0d trials bit-exact, synced at the first opportunity, within %0.2f bit at the mark and %0.2f bit tracking at %0.1f dB; worst mark error %0.3f bit at %s%s",
           trial - bad,
           trial,
           SYNC_TOL_BITS,
           TRACK_TOL_BITS,
           snr,
           worst,
           worst_at,
           why
           ));
  endtask
