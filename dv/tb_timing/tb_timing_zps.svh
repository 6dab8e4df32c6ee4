// Zero-phase start gate tests

  localparam int ZPS_GATE_DELAY = 14;
  localparam int ZPS_FREQ_CYCLE = 11;
  localparam int ZPS_JUMP_CYCLE = 15;
  localparam int ZPS_PULSE_CYCLE = 17;
  localparam int ZPS_FALL_FIRST = 8;
  localparam int ZPS_FALL_LAST = 20;
  localparam int IP_GATE_DELAY = 45;
  localparam int ZPS_SEED = 7300;
  localparam int ZPS_DATA_SEED = 7310;

  // Compare two interpolator traces over their first cycles
  function automatic bit same_output(input longint a[$], input longint b[$], input int cycles);
    if (a.size() < cycles || b.size() < cycles) return 0;
    for (int i = 0; i < cycles; i++) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  // Drop rgate once per trial so that its copy delayed by 14 cycles first reads low in each cycle
  // from w + 8 to w + 20. Every trial is compared with the model, and the report, the lock and
  // the interpolator output are checked against the gate rule of each step.
  task automatic test_zps_gate_fall(input string name);
    int steps[3] = '{17873, 26214, 43691};
    int bad = 0;
    int trials = 0;
    string first = "";
    set_channel(0);
    foreach (steps[s]) begin
      trial_t held;
      longint held_trace[$];
      longint early_trace[$];
      real phase = 0.3 * real'(steps[s]) / 16384.0;
      int w;
      int cycles;

      // Locate w with the gate held over the whole sector
      data_seed = ZPS_DATA_SEED + s;
      trace_ip = 1;
      run_trial(ZPS_SEED + s, steps[s], 0.003, phase, snr_db, CODE_BITS, 1, held);
      held_trace = ip_trace;
      w = held.model_zps_cycle - ZPS_PULSE_CYCLE;
      cycles = w + ZPS_FALL_FIRST - ZPS_GATE_DELAY + IP_GATE_DELAY;
      $display(
          "tb_timing: %s STEP %0d gate held: model report in cycle %0d, so w = %0d; %0d reports, F %0d, bit %0d, %0d model mismatches",
          name, steps[s], held.model_zps_cycle, w, held.zps_pulses, held.zps_freq, held.zps_bit,
          held.mismatches);
      trials++;
      if (held.hung || held.mismatches != 0 || held.model_zps_cycle == 0 || held.zps_pulses != 1)
      begin
        if (bad == 0)
          first = $sformatf("STEP %0d gate held: %s", steps[s], (held.mismatches != 0) ?
                            held.first_mismatch : $sformatf("%0d reports", held.zps_pulses));
        bad++;
        continue;
      end

      // Drop the gate at each cycle around the three steps
      for (int fall = ZPS_FALL_FIRST; fall <= ZPS_FALL_LAST; fall++) begin
        trial_t r;
        bit take_freq = fall > ZPS_FREQ_CYCLE;
        bit take_jump = fall > ZPS_JUMP_CYCLE;
        bit take_pulse = fall > ZPS_PULSE_CYCLE;
        bit as_held;
        bit as_early;
        string why = "";

        gate_fall = w + fall - ZPS_GATE_DELAY;
        run_trial(ZPS_SEED + s, steps[s], 0.003, phase, snr_db, CODE_BITS, 1, r);
        gate_fall = -1;
        if (fall == ZPS_FALL_FIRST) early_trace = ip_trace;
        as_held  = same_output(ip_trace, held_trace, cycles);
        as_early = same_output(ip_trace, early_trace, cycles);
        trials++;
        $display(
            "tb_timing: %s STEP %0d delayed gate low from w + %0d: %0d reports, lock %0d, output as held %0d, as w + %0d %0d, %0d model mismatches",
            name, steps[s], fall, r.zps_pulses, r.locked, as_held, ZPS_FALL_FIRST, as_early,
            r.mismatches);

        // Check the model comparison, then the rule at the ports
        if (r.hung) why = "hung";
        else if (r.mismatches != 0) why = r.first_mismatch;
        else if (r.zps_pulses != int'(take_pulse))
          why = $sformatf("%0d reports, expected %0d", r.zps_pulses, take_pulse);
        else if (take_pulse && (r.zps_cycle != held.zps_cycle || r.zps_freq != held.zps_freq
                 || r.zps_bit != held.zps_bit))
          why = $sformatf(
              "report in cycle %0d with F %0d bit %0d, expected cycle %0d F %0d bit %0d",
              r.zps_cycle, r.zps_freq, r.zps_bit, held.zps_cycle, held.zps_freq, held.zps_bit);
        else if (r.locked != take_pulse)
          why = $sformatf("lock %0d, expected %0d", r.locked, take_pulse);
        else if (as_held != take_jump)
          why = $sformatf("interpolator output %0s the held trial's",
                          as_held ? "equals" : "differs from");
        else if (as_early != !take_freq)
          why = $sformatf("interpolator output %0s that of the trial without F",
                          as_early ? "equals" : "differs from");
        if (why != "") begin
          if (bad == 0)
            first = $sformatf("STEP %0d delayed gate low from w + %0d: %s", steps[s], fall, why);
          bad++;
        end
      end
    end
    data_seed = -1;
    trace_ip = 0;
    report(name, bad == 0, (bad != 0) ? $sformatf(
           "%0d of %0d trials fail, first at %s", bad, trials, first) : $sformatf(
           "%0d trials bit-exact; report, lock and interpolator output as the gate rule gives for the delayed gate falling in w + %0d to w + %0d",
           trials,
           ZPS_FALL_FIRST,
           ZPS_FALL_LAST
           ));
  endtask
