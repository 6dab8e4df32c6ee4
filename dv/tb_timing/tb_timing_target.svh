// Asymmetry and loaded-target tests

  localparam int MRA_TRIALS = 4;
  localparam int LOADED_TRIALS = 4;
  localparam real MRA_LIMIT_SCALE = 28.0;

  // Channel asymmetry that a given MRA cancels. The conditioned sample is four times the ADC
  // sample, so MRA = m * 2^12 / ADC scale removes the y^2 term of y + m * y^2.
  function automatic real cancelled_asymmetry(input int setting);
    real adc_scale = real'(AMPLITUDE) / 4.0;
    return real'(setting) * adc_scale / 4096.0;
  endfunction

  function automatic real error_rms(input trial_t result);
    return (result.err_count[0] > 0) ? $sqrt(result.err_sum[0] / result.err_count[0]) : 0.0;
  endfunction

  // Count a run that differs from the model and keep the first difference
  task automatic note_run(inout int bad, inout string first, input trial_t result,
                          input string label);
    if (result.mismatches == 0 && !result.hung) return;
    if (bad == 0) first = $sformatf("%s %s", label, result.hung ? "hung" : result.first_mismatch);
    bad++;
  endtask

  // MRA at both extremes and two inner values, each on the channel asymmetry it cancels,
  // noiseless and at the bench's noise. Every sector is also read with MRA 0 and with the
  // extreme MRA of the wrong sign, and every run is compared with the model. The cancelling
  // MRA must leave less equalizer error than MRA 0 over the noiseless sectors, and a last
  // sector must saturate the conditioned sample through the correction alone.
  task automatic test_mra(input string name);
    int settings[MRA_TRIALS] = '{31, -32, 13, -7};
    int steps[MRA_TRIALS] = '{17873, 20480, 26214, 43691};
    int bad = 0;
    int runs = 0;
    int worse = 0;
    real corrected_sum[2] = '{0.0, 0.0};
    real plain_sum[2] = '{0.0, 0.0};
    int saturated = 0;
    string first = "";
    set_channel(0);
    for (int trial = 0; trial < 2 * MRA_TRIALS; trial++) begin
      trial_t corrected;
      trial_t plain;
      trial_t wrong;
      int index = trial % MRA_TRIALS;
      int noisy = trial / MRA_TRIALS;
      int opposite = (settings[index] > 0) ? -32 : 31;
      real snr = noisy ? snr_db : NOISELESS;
      real phase = real'($urandom_range(0, 999)) / 1000.0 * real'(steps[index]) / 16384.0;
      channel_mra = cancelled_asymmetry(settings[index]);

      // Read one sector with the cancelling MRA, with MRA 0 and with the opposite sign
      data_seed = 9000 + trial;
      mra = settings[index];
      run_trial(9000 + trial, steps[index], 0.003, phase, snr, LOCK_DATA_BITS, 1, corrected);
      mra = 0;
      run_trial(9000 + trial, steps[index], 0.003, phase, snr, LOCK_DATA_BITS, 1, plain);
      mra = opposite;
      run_trial(9000 + trial, steps[index], 0.003, phase, snr, LOCK_DATA_BITS, 1, wrong);
      mra = 0;
      data_seed = -1;
      $display(
          "tb_timing: %s trial %0d STEP %0d %s, channel asymmetry %0.4f: error rms %0.2f with MRA %0d, %0.2f with MRA 0, %0.2f with MRA %0d; %0d, %0d and %0d mismatches",
          name, trial, steps[index], noisy ? $sformatf("%0.1f dB", snr) : "noiseless",
          channel_mra, error_rms(corrected), settings[index], error_rms(plain), error_rms(wrong),
          opposite, corrected.mismatches, plain.mismatches, wrong.mismatches);

      // Check every run against the model and count the sectors the correction did not help
      note_run(bad, first, corrected, $sformatf("trial %0d MRA %0d", trial, settings[index]));
      note_run(bad, first, plain, $sformatf("trial %0d MRA 0", trial));
      note_run(bad, first, wrong, $sformatf("trial %0d MRA %0d", trial, opposite));
      runs += 3;
      if (!noisy && error_rms(corrected) >= error_rms(plain)) worse++;
      corrected_sum[noisy] += error_rms(corrected) ** 2;
      plain_sum[noisy] += error_rms(plain) ** 2;
    end

    // Drive the peaks to the ADC limit with MRA -32 on a positive asymmetry, so that the
    // correction saturates the conditioned sample, and read the same sector with MRA 0, which
    // must leave every conditioned sample inside the range
    begin
      trial_t limit;
      trial_t unsaturated;
      channel_mra = cancelled_asymmetry(31);
      channel_scale = MRA_LIMIT_SCALE;
      data_seed = 9010;
      mra = -32;
      run_trial(9010, steps[0], 0.003, 0.25, snr_db, LOCK_DATA_BITS, 1, limit);
      mra = 0;
      run_trial(9010, steps[0], 0.003, 0.25, snr_db, LOCK_DATA_BITS, 1, unsaturated);
      data_seed = -1;
      channel_scale = 0.0;
      $display(
          "tb_timing: %s ADC scale %0.1f, channel asymmetry %0.4f: %0d conditioned samples at the range ends with MRA -32 and %0d with MRA 0, %0d and %0d mismatches",
          name, MRA_LIMIT_SCALE, channel_mra, limit.cnd_limit, unsaturated.cnd_limit, limit.mismatches,
          unsaturated.mismatches);
      note_run(bad, first, limit, "saturation run");
      note_run(bad, first, unsaturated, "saturation run with MRA 0");
      runs += 2;
      saturated = (unsaturated.cnd_limit == 0) ? limit.cnd_limit : 0;
    end
    channel_mra = 0.0;
    report(name, bad == 0 && saturated > 0 && corrected_sum[0] < plain_sum[0], (bad != 0) ?
           $sformatf("%0d of %0d runs differ from the model, first at %s", bad, runs, first) :
           $sformatf(
           "%0d runs bit-exact; the cancelling MRA lowers the error on %0d of %0d noiseless sectors; mean square error %0.2f against %0.2f with MRA 0 noiseless, %0.2f against %0.2f at %0.1f dB; %0d conditioned samples saturated by MRA -32",
           runs,
           MRA_TRIALS - worse,
           MRA_TRIALS,
           corrected_sum[0] / MRA_TRIALS,
           plain_sum[0] / MRA_TRIALS,
           corrected_sum[1] / MRA_TRIALS,
           plain_sum[1] / MRA_TRIALS,
           snr_db,
           saturated
           ));
  endtask

  // The loaded target on the tanh channel, noiseless and at the bench's noise, bit-exact
  // against the model. The noiseless sectors must also sync at the first opportunity with
  // codeword samples that agree with the written bits through the loaded target.
  task automatic test_loaded(input string name);
    int steps[LOADED_TRIALS] = '{17873, 20480, 26214, 43691};
    int bad = 0;
    int missed = 0;
    string first = "";
    set_channel(0, 1);
    for (int trial = 0; trial < 2 * LOADED_TRIALS; trial++) begin
      trial_t r;
      bit noiseless = trial < LOADED_TRIALS;
      int step = steps[trial%LOADED_TRIALS];
      real phase = real'($urandom_range(0, 999)) / 1000.0 * real'(step) / 16384.0;
      run_trial(9100 + trial, step, 0.003, phase, noiseless ? NOISELESS : snr_db, LOCK_DATA_BITS, 1,
                r);
      $display(
          "tb_timing: %s trial %0d STEP %0d %s: %0d mismatches, sync %0s, codeword match %0.3f, error rms %0.2f",
          name, trial, step, noiseless ? "noiseless" : $sformatf("%0.1f dB", snr_db), r.mismatches,
          first_opportunity(r) ? "first opportunity" : "missed", r.match, error_rms(r));
      note_run(bad, first, r, $sformatf("trial %0d", trial));
      if (noiseless && !first_opportunity(r)) missed++;
    end
    report(name, bad == 0 && missed == 0, (bad != 0) ? $sformatf(
           "%0d of %0d trials differ from the model, first at %s", bad, 2 * LOADED_TRIALS, first)
           : $sformatf(
           "target %0d %0d %0d %0d %0d, %0d trials bit-exact, %0d of %0d noiseless trials synced at the first opportunity",
           LOADED_TARGET[0],
           LOADED_TARGET[1],
           LOADED_TARGET[2],
           LOADED_TARGET[3],
           LOADED_TARGET[4],
           2 * LOADED_TRIALS,
           LOADED_TRIALS - missed,
           LOADED_TRIALS
           ));
  endtask
