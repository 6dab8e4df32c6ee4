// Timing recovery bench
`include "wp_defs.vh"

module tb_timing;

  import "DPI-C" function int tb_ch_open(
    input int  seed,
    input real ratio,
    input real offset,
    input real phase,
    input real snr_db
  );
  import "DPI-C" function int tb_ch_push(input int bit_value);
  import "DPI-C" function int tb_ch_sample();
  import "DPI-C" function int tb_fe_open();
  import "DPI-C" function void tb_fe_cfg(input int words[9]);
  import "DPI-C" function int tb_fe_cycle(
    input int adc_word,
    input int rgate
  );
  import "DPI-C" function int tb_fe_out(input int index);

  localparam int TRIALS = 24;
  localparam int LEAD_BITS = 200;
  localparam int PRE_BITS = 128;
  localparam int SYNC_BITS = 16;
  localparam int DATA_BITS = 900;
  localparam int TAIL_BITS = 120;
  localparam int CYCLE_LIMIT = 4000;
  localparam int MISMATCH_PRINT = 5;
  localparam real SYNC_TOL_BITS = 0.15;
  localparam real TRACK_TOL_BITS = 0.2;
  localparam int TRACK_FIRST = 400;
  localparam real NCO_ONE = 2097152.0;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // Settings and ports
  reg  [  `WP_FECFG_W-1:0] fe_cfg;
  reg  [`WP_ADC_BUS_W-1:0] adc_data;
  reg                      rgate;
  wire [   `WP_BEAT_W-1:0] cnd_data;
  wire [    `WP_LANES-1:0] cnd_erase;
  wire                     cnd_gate;
  wire                     ip_valid;
  wire [   `WP_BEAT_W-1:0] ip_data;
  wire [    `WP_LANES-1:0] ip_erase;
  wire                     ip_gate;
  wire                     ip_zps_valid;
  wire [             15:0] ip_zps_bit;
  wire [    `WP_NCO_W-1:0] ip_zps_freq;
  wire                     ag_valid;
  wire [   `WP_BEAT_W-1:0] ag_data;
  wire [    `WP_LANES-1:0] ag_erase;
  wire                     ag_gate;
  wire [             11:0] agc_gain;
  wire                     eq_valid;
  wire [   `WP_BEAT_W-1:0] eq_data;
  wire [   `WP_BEAT_W-1:0] eq_ideal;
  wire [    `WP_LANES-1:0] eq_dec;
  wire [    `WP_LANES-1:0] eq_erase;
  wire                     eq_gate;
  wire [    `WP_NCO_W-1:0] tl_adj;
  wire                     tl_lock;
  wire [             15:0] tl_freq;

  wp_cond u_cond (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .rgate    (rgate),
      .fe_cfg   (fe_cfg),
      .cnd_data (cnd_data),
      .cnd_erase(cnd_erase),
      .cnd_gate (cnd_gate)
  );

  wp_interp u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .cnd_data    (cnd_data),
      .cnd_erase   (cnd_erase),
      .cnd_gate    (cnd_gate),
      .tl_adj      (tl_adj),
      .tl_lock     (tl_lock),
      .ip_valid    (ip_valid),
      .ip_data     (ip_data),
      .ip_erase    (ip_erase),
      .ip_gate     (ip_gate),
      .ip_zps_valid(ip_zps_valid),
      .ip_zps_bit  (ip_zps_bit),
      .ip_zps_freq (ip_zps_freq)
  );

  wp_agc u_agc (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_cfg  (fe_cfg),
      .ip_valid(ip_valid),
      .ip_data (ip_data),
      .ip_erase(ip_erase),
      .ip_gate (ip_gate),
      .eq_valid(eq_valid),
      .eq_data (eq_data),
      .eq_ideal(eq_ideal),
      .eq_erase(eq_erase),
      .eq_gate (eq_gate),
      .ag_valid(ag_valid),
      .ag_data (ag_data),
      .ag_erase(ag_erase),
      .ag_gate (ag_gate),
      .agc_gain(agc_gain)
  );

  wp_eq u_eq (
      .clk     (clk),
      .rst_n   (rst_n),
      .fe_cfg  (fe_cfg),
      .ag_valid(ag_valid),
      .ag_data (ag_data),
      .ag_erase(ag_erase),
      .ag_gate (ag_gate),
      .eq_valid(eq_valid),
      .eq_data (eq_data),
      .eq_ideal(eq_ideal),
      .eq_dec  (eq_dec),
      .eq_erase(eq_erase),
      .eq_gate (eq_gate)
  );

  wp_timing_loop u_timing_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .eq_valid    (eq_valid),
      .eq_data     (eq_data),
      .eq_ideal    (eq_ideal),
      .eq_erase    (eq_erase),
      .eq_gate     (eq_gate),
      .ip_zps_valid(ip_zps_valid),
      .ip_zps_bit  (ip_zps_bit),
      .ip_zps_freq (ip_zps_freq),
      .tl_adj      (tl_adj),
      .tl_lock     (tl_lock),
      .tl_freq     (tl_freq)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int count_hist[5];
  int edge_hits = 0;
  int lock_pass = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("tb_timing: FAIL %s", what);
    end
  endtask

  // Loop gains
  real snr_db = 26.0;
  int  kp_acq = 7;
  int  ki_acq = 10;
  int  kp_trk = 8;
  int  ki_trk = 11;

  // Build the settings record
  task automatic set_cfg(input int step);
    fe_cfg = '0;
    fe_cfg[`WP_F_DC_SHIFT_LSB+:4] = 4'd8;
    fe_cfg[`WP_F_STEP_LSB+:16] = step[15:0];
    fe_cfg[`WP_F_KP_ACQ_LSB+:4] = kp_acq[3:0];
    fe_cfg[`WP_F_KI_ACQ_LSB+:4] = ki_acq[3:0];
    fe_cfg[`WP_F_KP_TRK_LSB+:4] = kp_trk[3:0];
    fe_cfg[`WP_F_KI_TRK_LSB+:4] = ki_trk[3:0];
    fe_cfg[`WP_F_ACQ_LEN_LSB+:8] = 8'd200;
    fe_cfg[`WP_F_AGC_TGT_LSB+:7] = 7'd40;
    fe_cfg[`WP_F_AGC_SHIFT_LSB+:4] = 4'd4;
    fe_cfg[`WP_F_EQ_MU_LSB+:4] = 4'd2;
    fe_cfg[`WP_F_EQ_TAPS_LSB+4*8+:8] = 8'd32;
    fe_cfg[`WP_F_TARGET_LSB+:30] = 30'h0841_8408;
    fe_cfg[`WP_F_PRE_LEN_LSB+:8] = 8'd128;
  endtask

  task automatic send_cfg_to_model();
    int words[9];
    for (int i = 0; i < 9; i++) begin
      words[i] = (i * 32 < `WP_FECFG_W) ? int'(fe_cfg[i*32+:32]) : 0;
    end
    words[8] = int'({16'd0, fe_cfg[`WP_FECFG_W-1:256]});
    tb_fe_cfg(words);
  endtask

  // Compare one output with the model
  int mismatches;
  task automatic compare(input string name, input int dut, input int model, input int cycle);
    if (dut != model) begin
      if (mismatches < MISMATCH_PRINT) begin
        $display("tb_timing: cycle %0d %s rtl %0h model %0h", cycle, name, dut, model);
      end
      mismatches++;
    end
  endtask

  // Wrap a phase difference to half a bit
  function automatic real wrap_half(input real value);
    real v = value - $floor(value);
    return (v >= 0.5) ? v - 1.0 : v;
  endfunction

  // Run one sector through the front end and the model
  task automatic run_trial(input int trial, input int step, input real offset, input real phase);
    real ratio = real'(step) / 16384.0;
    real period = ratio * (1.0 + offset);
    int bits[$];
    int gate_on;
    int gate_off;
    int cycle;
    int sample;
    int word;
    int adc_lane;
    real sync_phase[$];
    real track_phase[$];
    real ref_sum_cos = 0.0;
    real ref_sum_sin = 0.0;
    real ref_phase;
    real worst_sync = 0.0;
    real worst_track = 0.0;
    real step_final;
    bit hung = 0;

    $display("tb_timing: trial %0d STEP %0d offset %0.4f phase %0.3f", trial, step, offset, phase);
    mismatches = 0;
    set_cfg(step);
    void'(tb_ch_open(1000 + trial, ratio, offset, phase, snr_db));
    if (tb_fe_open() < 0) begin
      check(0, "model open");
      return;
    end
    send_cfg_to_model();

    // Build the bit sequence
    for (int i = 0; i < LEAD_BITS; i++) bits.push_back($urandom_range(0, 1));
    for (int i = 0; i < PRE_BITS; i++) bits.push_back((i % 4) < 2 ? 1 : 0);
    for (int i = 0; i < SYNC_BITS; i++) bits.push_back((16'h5A3C >> (15 - i)) & 1);
    for (int i = 0; i < DATA_BITS + TAIL_BITS; i++) bits.push_back($urandom_range(0, 1));
    foreach (bits[i]) void'(tb_ch_push(bits[i]));

    // Raise the gate four bits into the preamble, clear of the lead-in ISI
    gate_on = int'($floor(((LEAD_BITS + 4) * period - phase) / 4.0));
    gate_off =
        int'($floor(((LEAD_BITS + PRE_BITS + SYNC_BITS + DATA_BITS) * period - phase) / 4.0));

    // Reset the front end
    rst_n = 1'b0;
    rgate = 1'b0;
    adc_data = '0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;

    for (cycle = 0; cycle < gate_off + 60; cycle++) begin
      if (cycle >= CYCLE_LIMIT) begin
        hung = 1;
        break;
      end

      // Drive the ADC word
      word = 0;
      for (int i = 0; i < 4; i++) begin
        sample   = tb_ch_sample();
        adc_lane = (sample == -100) ? 0 : sample;
        word |= (adc_lane & 6'h3f) << (6 * i);
      end
      adc_data = word[23:0];
      rgate = (cycle >= gate_on) && (cycle < gate_off);
      void'(tb_fe_cycle(word, int'(rgate)));
      #0.5;

      // Compare the outputs of this cycle
      compare("cnd_data", int'(cnd_data), tb_fe_out(0), cycle);
      compare("cnd_erase", int'(cnd_erase), tb_fe_out(1), cycle);
      compare("cnd_gate", int'(cnd_gate), tb_fe_out(2), cycle);
      compare("ip_valid", int'(ip_valid), tb_fe_out(3), cycle);
      if (ip_valid) begin
        compare("ip_data", int'(ip_data), tb_fe_out(4), cycle);
        compare("ip_erase", int'(ip_erase), tb_fe_out(5), cycle);
      end
      compare("ip_gate", int'(ip_gate), tb_fe_out(6), cycle);
      compare("ip_zps_valid", int'(ip_zps_valid), tb_fe_out(7), cycle);
      if (ip_zps_valid) begin
        compare("ip_zps_bit", int'(ip_zps_bit), tb_fe_out(8), cycle);
        compare("ip_zps_freq", int'({{8{ip_zps_freq[23]}}, ip_zps_freq}), tb_fe_out(9), cycle);
      end
      compare("ag_valid", int'(ag_valid), tb_fe_out(10), cycle);
      if (ag_valid) compare("ag_data", int'(ag_data), tb_fe_out(11), cycle);
      compare("agc_gain", int'(agc_gain), tb_fe_out(14), cycle);
      compare("eq_valid", int'(eq_valid), tb_fe_out(15), cycle);
      if (eq_valid) begin
        compare("eq_data", int'(eq_data), tb_fe_out(16), cycle);
        compare("eq_ideal", int'(eq_ideal), tb_fe_out(17), cycle);
      end
      compare("tl_adj", int'({{8{tl_adj[23]}}, tl_adj}), tb_fe_out(21), cycle);
      compare("tl_lock", int'(tl_lock), tb_fe_out(22), cycle);
      compare("tl_freq", int'({{16{tl_freq[15]}}, tl_freq}), tb_fe_out(23), cycle);

      // Record the NCO instants of this cycle
      if (u_interp.gate1_reg) begin
        int k = 0;
        for (int j = 0; j < 4; j++) begin
          if (u_interp.below[j]) begin
            real t_samples;
            real bit_time;
            int  bit_index = int'(u_interp.count) + j;
            case (j)
              0: t_samples = real'(u_interp.t0) / NCO_ONE;
              1: t_samples = real'(u_interp.t1) / NCO_ONE;
              2: t_samples = real'(u_interp.t2) / NCO_ONE;
              default: t_samples = real'(u_interp.t3) / NCO_ONE;
            endcase
            bit_time = (4.0 * (cycle - 6) + t_samples + phase) / period;
            if (bit_index >= PRE_BITS && bit_index < PRE_BITS + SYNC_BITS) begin
              sync_phase.push_back(bit_time);
            end
            if (bit_index >= TRACK_FIRST && bit_index < PRE_BITS + SYNC_BITS + DATA_BITS - 20) begin
              track_phase.push_back(bit_time);
              ref_sum_cos += $cos(6.283185307 * bit_time);
              ref_sum_sin += $sin(6.283185307 * bit_time);
            end
            k++;
          end
        end
        count_hist[k]++;
        if (!u_interp.start1_reg && u_interp.pos_reg == 0) edge_hits++;
      end else begin
        count_hist[0]++;
      end
      @(posedge clk);
    end

    // Judge the trial
    check(!hung, $sformatf("trial %0d finished within the cycle limit", trial));
    check(mismatches == 0, $sformatf(
          "trial %0d bit-exact against the model (%0d mismatches)", trial, mismatches));
    ref_phase = $atan2(ref_sum_sin, ref_sum_cos) / 6.283185307;
    foreach (sync_phase[i]) begin
      real d = wrap_half(sync_phase[i] - ref_phase);
      if (d < 0) d = -d;
      if (d > worst_sync) worst_sync = d;
    end
    foreach (track_phase[i]) begin
      real d = wrap_half(track_phase[i] - ref_phase);
      if (d < 0) d = -d;
      if (d > worst_track) worst_track = d;
    end
    step_final = real'(u_interp.step_reg_nco) / NCO_ONE;
    $display("tb_timing: trial %0d ZPS phase %0d drift %0d (2^-12 bit)", trial,
             u_interp.u_zps.phase_reg, u_interp.u_zps.drift_reg);
    $display(
        "tb_timing: trial %0d sync-mark phase error %0.3f bit, tracking error %0.3f bit, step %0.5f for %0.5f samples per bit",
        trial, worst_sync, worst_track, step_final, period);
    check(sync_phase.size() == SYNC_BITS && worst_sync <= SYNC_TOL_BITS, $sformatf(
          "trial %0d locked by the sync mark", trial));
    check(track_phase.size() > 0 && worst_track <= TRACK_TOL_BITS, $sformatf(
          "trial %0d tracks through the data", trial));
    if (sync_phase.size() == SYNC_BITS && worst_sync <= SYNC_TOL_BITS) lock_pass++;
  endtask

  // Trial list
  int  steps  [4] = '{17873, 20480, 26214, 43691};
  real offsets[3] = '{-0.003, 0.0, 0.003};

  initial begin
    $display("tb_timing: start");
    void'($value$plusargs("kp_acq=%d", kp_acq));
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("ki_acq=%d", ki_acq));
    void'($value$plusargs("kp_trk=%d", kp_trk));
    void'($value$plusargs("ki_trk=%d", ki_trk));
    for (int trial = 0; trial < TRIALS; trial++) begin
      int  step;
      real offset;
      real phase;
      step   = steps[trial%4];
      offset = offsets[(trial/4)%3];
      phase  = real'($urandom_range(0, 999)) / 1000.0 * real'(step) / 16384.0;
      run_trial(trial, step, offset, phase);
    end
    $display(
        "tb_timing: instants per cycle 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d, instants on a cycle edge %0d",
        count_hist[0], count_hist[1], count_hist[2], count_hist[3], count_hist[4], edge_hits);
    check(count_hist[4] > 0, "cycles with four instants occur");
    check(count_hist[0] > 0, "cycles with no instant occur");
    check(edge_hits > 0, "instants exactly on a cycle edge occur");
    $display("tb_timing: locked by the sync mark in %0d of %0d trials", lock_pass, TRIALS);
    $display("tb_timing: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_timing: failures");
    $finish;
  end

endmodule
