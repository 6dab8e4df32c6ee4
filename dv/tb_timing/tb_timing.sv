// Timing recovery bench
`include "wp_defs.vh"

module tb_timing;

  import "DPI-C" function int tb_ch_open(
    input int  seed,
    input int  kind,
    input real density,
    input real ratio,
    input real offset,
    input real phase,
    input real snr_db
  );
  import "DPI-C" function int tb_ch_set(
    input int  param,
    input real value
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
  import "DPI-C" function longint tb_eq_taps(
    input int  kind,
    input real density,
    input int  amplitude,
    input int  g0,
    input int  g1,
    input int  g2,
    input int  g3,
    input int  g4
  );
  import "DPI-C" function int tb_eq_taps_high(
    input int  kind,
    input real density,
    input int  amplitude,
    input int  g0,
    input int  g1,
    input int  g2,
    input int  g3,
    input int  g4
  );
  import "DPI-C" function int tb_eq_delay(
    input int  kind,
    input real density,
    input int  amplitude,
    input int  g0,
    input int  g1,
    input int  g2,
    input int  g3,
    input int  g4
  );
  import "DPI-C" function real tb_preamble_rms(
    input int  kind,
    input real density,
    input int  amplitude
  );

  localparam int LEAD_BITS = 200;
  localparam int PRE_BITS = 128;
  localparam int GATE_BITS = 4;
  localparam int BAK_OFF = 32;
  localparam int MARK_BITS = 16;
  localparam int NB = 1;
  localparam int CODE_BITS = 384 * NB;
  localparam int LOCK_DATA_BITS = 900;
  localparam int TAIL_BITS = 120;
  localparam int CYCLE_LIMIT = 12000;
  localparam int ERR_WINDOW = 4096;
  localparam int ERR_WINDOWS = 10;
  localparam int DRIFT_BITS = 36864;
  localparam int AMPLITUDE = 64;
  localparam int SYNC_TRIALS = 1000;
  localparam real SYNC_RATE_MIN = 0.99;
  localparam real SYNC_TOL_BITS = 0.15;
  localparam real TRACK_TOL_BITS = 0.2;
  localparam int TRACK_FIRST = 400;
  localparam real NCO_ONE = 2097152.0;
  localparam int MAIN_DELAY = 32;
  localparam int NCO_OFFSET = 6 + MAIN_DELAY;
  localparam int PRIMARY = 16'hFCB3;
  localparam int BACKUP = 16'hD61F;
  localparam real MATCH_MIN = 0.8;
  localparam int HEAD_BITS = 40;
  localparam int PAD_FIRST = 32768;
  localparam int PAD_BITS = 1024;
  localparam int CODE_POSITION = PRE_BITS - GATE_BITS + 3 * MARK_BITS + 2;
  localparam real NOISELESS = 200.0;
  localparam real ZONE_SNR_DB = 20.0;
  localparam int TRAIN_FIRST = 4;
  localparam real EDGE_BITS = 0.2;
  localparam real PRE_AGREE_MIN = 0.9;
  localparam real PRE_TRIAL_SHARE = 0.95;
  localparam int PRE_TRIALS = 40;
  localparam int CHP_ADC_SCALE = 8;
  localparam int CHP_MRA = 9;
  localparam int LOADED_TARGET[5] = '{4, 14, 22, 20, 10};
  localparam int SLIP_SEED = 901093;
  localparam int SLIP_DATA_SEED = 425335;
  localparam int SLIP_PHASE_STEPS = 5467;
  localparam real SLIP_OFFSET = -0.003;
  localparam real SLIP_SNR_DB = 24.0;
  localparam int SLIP_NB = 11;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #2 clk = ~clk;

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
  wire                     eq_tone;
  wire                     eq_gate;
  wire                     eq_base_valid;
  wire [   `WP_BASE_W-1:0] eq_base_error;
  wire [    `WP_NCO_W-1:0] tl_adj;
  wire                     tl_lock;
  wire [             15:0] tl_freq;

  wp_cond u_cond (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_data     (adc_data),
      .rgate        (rgate),
      .fe_cfg       (fe_cfg),
      .eq_base_valid(eq_base_valid),
      .eq_base_error(eq_base_error),
      .cnd_data     (cnd_data),
      .cnd_erase    (cnd_erase),
      .cnd_gate     (cnd_gate)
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
      .eq_dec  (eq_dec),
      .eq_gate (eq_gate),
      .ag_valid(ag_valid),
      .ag_data (ag_data),
      .ag_erase(ag_erase),
      .ag_gate (ag_gate),
      .agc_gain(agc_gain)
  );

  wp_eq u_eq (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_cfg       (fe_cfg),
      .ag_valid     (ag_valid),
      .ag_data      (ag_data),
      .ag_erase     (ag_erase),
      .ag_gate      (ag_gate),
      .eq_valid     (eq_valid),
      .eq_data      (eq_data),
      .eq_ideal     (eq_ideal),
      .eq_dec       (eq_dec),
      .eq_erase     (eq_erase),
      .eq_tone      (eq_tone),
      .eq_gate      (eq_gate),
      .eq_base_valid(eq_base_valid),
      .eq_base_error(eq_base_error)
  );

  wire                      fe_beat_valid;
  wire [    `WP_BEAT_W-1:0] fe_beat_data;
  wire [     `WP_LANES-1:0] fe_beat_erase;
  wire [`WP_BEAT_IDX_W-1:0] fe_beat_index;
  wire                      fe_beat_last;
  wire                      fe_done_valid;
  wire [   `WP_FE_ST_W-1:0] fe_done_status;
  wire                      fe_done_backup;
  wire                      fe_done_ta;
  wire [               3:0] fe_sync_err;
  wire                      fe_lead;

  wp_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_cfg        (fe_cfg),
      .eq_valid      (eq_valid),
      .eq_data       (eq_data),
      .eq_dec        (eq_dec),
      .eq_erase      (eq_erase),
      .eq_tone       (eq_tone),
      .eq_gate       (eq_gate),
      .fe_beat_valid (fe_beat_valid),
      .fe_beat_data  (fe_beat_data),
      .fe_beat_erase (fe_beat_erase),
      .fe_beat_index (fe_beat_index),
      .fe_beat_last  (fe_beat_last),
      .fe_done_valid (fe_done_valid),
      .fe_done_status(fe_done_status),
      .fe_done_backup(fe_done_backup),
      .fe_done_ta    (fe_done_ta),
      .fe_sync_err   (fe_sync_err),
      .fe_lead       (fe_lead)
  );

  wp_timing_loop u_timing_loop (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_cfg      (fe_cfg),
      .eq_valid    (eq_valid),
      .eq_data     (eq_data),
      .eq_ideal    (eq_ideal),
      .eq_erase    (eq_erase),
      .eq_dec      (eq_dec),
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

  task automatic report(input string name, input bit ok, input string detail);
    if (ok) begin
      passed++;
      $display("TEST %s PASS %s", name, detail);
    end else begin
      failed++;
      $display("TEST %s FAIL %s", name, detail);
    end
  endtask

  // Zone settings
  real snr_db = 26.0;
  int kp_acq = 5;
  int ki_acq = 9;
  int kp_trk;
  int ki_trk;
  int kp_trk_arg = -1;
  int ki_trk_arg = -1;
  int acq_len = 112;
  int mrk_len = 0;
  int sync_tol = 3;
  int dc_shift = 8;
  int agc_shift = 4;
  int pad_agc_shift = 1;
  int run_first = 0;
  int run_length = 0;
  int sync_trials = SYNC_TRIALS;
  int show_mismatches = 0;
  int trace_seed = -1;
  int eq_mu = 2;
  bit eq_freeze = 0;
  int blc_shift = 0;
  int mra = 0;
  real channel_mra = 0.0;
  real channel_scale = 0.0;
  int eq_gear = 0;
  int eq_glen = 0;
  int nb = NB;
  int target_taps[5];
  bit [63:0] eq_low;
  bit [15:0] eq_high;
  int agc_target;
  int eq_delay;
  int channel_kind;
  real channel_density;

  // Pick the channel and derive the zone equalizer and AGC target for it, on the channel's
  // standard target or on the loaded one
  task automatic set_channel(input int kind, input bit loaded = 0);
    longint taps;
    channel_kind = kind;
    if (kind == 0) begin
      channel_density = 1.5;
      target_taps = '{8, 16, 24, 16, 8};
    end else begin
      channel_density = 2.5;
      target_taps = '{12, 24, 0, -24, -12};
    end
    if (loaded) target_taps = LOADED_TARGET;

    // Take the recommended tracking gains of the target unless given
    // The timing detector has a higher gain with EEPR4 than with PR(12321).
    kp_trk = (kp_trk_arg >= 0) ? kp_trk_arg : (kind == 0 ? 5 : 6);
    ki_trk = (ki_trk_arg >= 0) ? ki_trk_arg : (kind == 0 ? 8 : 12);
    taps = tb_eq_taps(
        kind,
        channel_density,
        AMPLITUDE,
        target_taps[0],
        target_taps[1],
        target_taps[2],
        target_taps[3],
        target_taps[4]
    );
    eq_low = taps;
    eq_high = 16'(tb_eq_taps_high(
        kind,
        channel_density,
        AMPLITUDE,
        target_taps[0],
        target_taps[1],
        target_taps[2],
        target_taps[3],
        target_taps[4]
    ));
    agc_target = int'(tb_preamble_rms(kind, channel_density, AMPLITUDE) + 0.5);
    eq_delay = tb_eq_delay(
        kind,
        channel_density,
        AMPLITUDE,
        target_taps[0],
        target_taps[1],
        target_taps[2],
        target_taps[3],
        target_taps[4]
    );
    $display(
        "tb_timing: %0s channel at density %0.1f, target %0d %0d %0d %0d %0d, equalizer taps %016h %04h, AGC target %0d, tracking gains %0d and %0d",
        kind == 0 ? "tanh" : "Lorentzian", channel_density, target_taps[0], target_taps[1],
        target_taps[2], target_taps[3], target_taps[4], eq_low, eq_high, agc_target, kp_trk,
        ki_trk);
  endtask

  // Build the settings record
  task automatic set_cfg(input int step);
    fe_cfg = '0;
    fe_cfg[`WP_F_DC_SHIFT_LSB+:4] = dc_shift[3:0];
    fe_cfg[`WP_F_MRA_LSB+:6] = mra[5:0];
    fe_cfg[`WP_F_STEP_LSB+:16] = step[15:0];
    fe_cfg[`WP_F_KP_ACQ_LSB+:4] = kp_acq[3:0];
    fe_cfg[`WP_F_KI_ACQ_LSB+:4] = ki_acq[3:0];
    fe_cfg[`WP_F_KP_TRK_LSB+:4] = kp_trk[3:0];
    fe_cfg[`WP_F_KI_TRK_LSB+:4] = ki_trk[3:0];
    fe_cfg[`WP_F_ACQ_LEN_LSB+:8] = acq_len[7:0];
    fe_cfg[`WP_F_AGC_TGT_LSB+:7] = agc_target[6:0];
    fe_cfg[`WP_F_AGC_SHIFT_LSB+:4] = agc_shift[3:0];
    fe_cfg[`WP_F_EQ_MU_LSB+:4] = eq_mu[3:0];
    fe_cfg[`WP_F_EQ_FREEZE_BIT] = eq_freeze;
    fe_cfg[`WP_F_EQ_TAPS_LSB+:64] = eq_low;
    fe_cfg[`WP_F_EQ_TAPS_LSB+64+:16] = eq_high;
    for (int i = 0; i < 5; i++) fe_cfg[`WP_F_TARGET_LSB+6*i+:6] = target_taps[i][5:0];
    fe_cfg[`WP_F_PRE_LEN_LSB+:8] = PRE_BITS[7:0];
    fe_cfg[`WP_F_SYNC_PRI_LSB+:16] = PRIMARY[15:0];
    fe_cfg[`WP_F_SYNC_BAK_LSB+:16] = BACKUP[15:0];
    fe_cfg[`WP_F_SYNC_TOL_LSB+:3] = sync_tol[2:0];
    fe_cfg[`WP_F_SYNC_WIN_LSB+:8] = 8'd160;
    fe_cfg[`WP_F_BAK_OFF_LSB+:8] = BAK_OFF[7:0];
    fe_cfg[`WP_F_LEAD_LSB+:16] = 16'd100;
    fe_cfg[`WP_F_NB_LSB+:7] = nb[6:0];
    fe_cfg[`WP_F_BLC_SHIFT_LSB+:4] = blc_shift[3:0];
    fe_cfg[`WP_F_EQ_GEAR_LSB+:2] = eq_gear[1:0];
    fe_cfg[`WP_F_EQ_GLEN_LSB+:6] = eq_glen[5:0];
    fe_cfg[`WP_F_MRK_LEN_LSB+:4] = mrk_len[3:0];
  endtask

  task automatic send_cfg_to_model();
    int words[9];
    for (int i = 0; i < 8; i++) words[i] = int'(fe_cfg[i*32+:32]);
    words[8] = int'(fe_cfg[`WP_FECFG_W-1:256]);
    tb_fe_cfg(words);
  endtask

  // Trial outcome
  typedef struct {
    bit hung;
    int mismatches;
    string first_mismatch;
    bit done;
    int status;
    bit backup;
    int sync_err;
    real match;
    real head_match;
    int sync_count;
    real worst_sync;
    real worst_track;
    int track_count;
    int zps_bit;
    real err_sum[ERR_WINDOWS];
    int err_count[ERR_WINDOWS];
    real after_sum;
    int after_count;
    int pre_agree;
    int pre_judged;
    int cnd_limit;
    int zps_pulses;
    int zps_cycle;
    int zps_freq;
    int model_zps_cycle;
    bit locked;
  } trial_t;

  // Compare one output with the model
  task automatic compare(inout trial_t result, input string name, input int dut, input int model,
                         input int cycle, input int adc_word, input bit gate);
    if (dut != model) begin
      if (result.mismatches == 0) begin
        result.first_mismatch = $sformatf(
            "cycle %0d %s: stimulus adc_data %06h rgate %0d, expected %08h, seen %08h",
            cycle,
            name,
            adc_word,
            gate,
            model,
            dut
        );
      end
      // Print the first mismatches when asked
      if (show_mismatches > result.mismatches)
        $display(
            "tb_timing: mismatch cycle %0d %s expected %08h seen %08h", cycle, name, model, dut
        );
      result.mismatches++;
    end
  endtask

  // Wrap a phase difference to half a bit
  function automatic real wrap_half(input real value);
    real v = value - $floor(value);
    return (v >= 0.5) ? v - 1.0 : v;
  endfunction

  // Written bits come from the bench's random sequence, or from a sequence of their own when
  // data_seed is set, so that runs with different settings can share one sector
  int data_seed = -1;
  int data_state;

  function automatic int draw_bit();
    if (data_seed < 0) return $urandom_range(0, 1);
    data_state = data_state * 1103515245 + 12345;
    return (data_state >>> 16) & 1;
  endfunction

  // A gate_fall of zero or more ends the gate in that cycle instead of after the codeword, and
  // trace_ip keeps the interpolator output of every cycle in ip_trace (valid flag in bit 32)
  int gate_fall = -1;
  bit trace_ip = 0;
  longint ip_trace[$];

  // Run one sector through the front end and, if asked, the model
  task automatic run_trial(input int seed, input int step, input real offset, input real phase,
                           input real snr, input int data_bits, input bit with_model,
                           output trial_t result);
    real ratio = real'(step) / 16384.0;
    real period = ratio * (1.0 + offset);
    int bits[$];
    int code_first;
    int gate_on;
    int gate_off;
    int sample;
    int word;
    int adc_lane;
    real track_phase[$];
    real sync_phase[$];
    real ref_sum_cos = 0.0;
    real ref_sum_sin = 0.0;
    real ref_phase;
    int agree = 0;
    int judged = 0;
    int head_agree = 0;
    int head_judged = 0;
    int eq_position = 0;
    bit eq_gate_seen = 0;
    real instant_time[int];
    int decision_at[int];

    result = '{default: 0, first_mismatch: ""};
    data_state = data_seed;
    set_cfg(step);
    void'(tb_ch_open(seed, channel_kind, channel_density, ratio, offset, phase, snr));
    if (channel_mra != 0.0) void'(tb_ch_set(CHP_MRA, channel_mra));
    if (channel_scale != 0.0) void'(tb_ch_set(CHP_ADC_SCALE, channel_scale));
    if (with_model) begin
      void'(tb_fe_open());
      send_cfg_to_model();
    end

    // Lead-in, preamble, marks, codeword and tail
    for (int i = 0; i < LEAD_BITS; i++) bits.push_back(draw_bit());
    for (int i = 0; i < PRE_BITS; i++) bits.push_back((i % 4) < 2 ? 1 : 0);
    for (int i = 0; i < MARK_BITS; i++) bits.push_back((PRIMARY >> (15 - i)) & 1);
    for (int i = MARK_BITS; i < BAK_OFF; i++) bits.push_back(0);
    for (int i = 0; i < MARK_BITS; i++) bits.push_back((BACKUP >> (15 - i)) & 1);
    code_first = bits.size();
    for (int i = 0; i < data_bits + TAIL_BITS; i++) begin
      int bit_value = draw_bit();
      bits.push_back((i >= run_first && i < run_first + run_length) ? 0 : bit_value);
    end
    foreach (bits[i]) void'(tb_ch_push(bits[i]));

    // Raise the gate a few bits into the preamble, clear of the lead-in ISI
    gate_on = int'($floor(((LEAD_BITS + GATE_BITS) * period - phase) / 4.0));
    gate_off = int'($floor(((code_first + data_bits + 32) * period - phase) / 4.0));
    if (gate_fall >= 0) gate_off = gate_fall;
    ip_trace.delete();

    rst_n = 1'b0;
    rgate = 1'b0;
    adc_data = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    for (int cycle = 0; cycle < gate_off + 120; cycle++) begin
      if (cycle >= CYCLE_LIMIT) begin
        result.hung = 1;
        break;
      end

      // Drive the ADC word away from the clock edge
      #1;
      word = 0;
      for (int i = 0; i < 4; i++) begin
        sample   = tb_ch_sample();
        adc_lane = (sample == -100) ? 0 : sample;
        word |= (adc_lane & 6'h3f) << (6 * i);
      end
      adc_data = word[23:0];
      rgate = (cycle >= gate_on) && (cycle < gate_off);
      if (with_model) void'(tb_fe_cycle(word, int'(rgate)));
      #2;

      // Count conditioned samples at the ends of their range
      for (int j = 0; j < 4; j++)
      if ($signed(cnd_data[8*j+:8]) == 127 || $signed(cnd_data[8*j+:8]) == -128) result.cnd_limit++;

      // Compare the outputs of this cycle
      if (with_model) begin
        compare(result, "cnd_data", int'(cnd_data), tb_fe_out(0), cycle, word, rgate);
        compare(result, "cnd_erase", int'(cnd_erase), tb_fe_out(1), cycle, word, rgate);
        compare(result, "cnd_gate", int'(cnd_gate), tb_fe_out(2), cycle, word, rgate);
        compare(result, "ip_valid", int'(ip_valid), tb_fe_out(3), cycle, word, rgate);
        if (ip_valid) begin
          compare(result, "ip_data", int'(ip_data), tb_fe_out(4), cycle, word, rgate);
          compare(result, "ip_erase", int'(ip_erase), tb_fe_out(5), cycle, word, rgate);
        end
        compare(result, "ip_gate", int'(ip_gate), tb_fe_out(6), cycle, word, rgate);
        compare(result, "ip_zps_valid", int'(ip_zps_valid), tb_fe_out(7), cycle, word, rgate);
        if (ip_zps_valid) begin
          compare(result, "ip_zps_bit", int'(ip_zps_bit), tb_fe_out(8), cycle, word, rgate);
          compare(result, "ip_zps_freq", int'({{8{ip_zps_freq[23]}}, ip_zps_freq}), tb_fe_out(9),
                  cycle, word, rgate);
        end
        compare(result, "ag_valid", int'(ag_valid), tb_fe_out(10), cycle, word, rgate);
        if (ag_valid) compare(result, "ag_data", int'(ag_data), tb_fe_out(11), cycle, word, rgate);
        compare(result, "agc_gain", int'(agc_gain), tb_fe_out(14), cycle, word, rgate);
        compare(result, "eq_valid", int'(eq_valid), tb_fe_out(15), cycle, word, rgate);
        compare(result, "ag_gate", int'(ag_gate), tb_fe_out(13), cycle, word, rgate);
        compare(result, "eq_gate", int'(eq_gate), tb_fe_out(20), cycle, word, rgate);
        compare(result, "eq_tone", int'(eq_tone), tb_fe_out(38), cycle, word, rgate);
        compare(result, "eq_base_valid", int'(eq_base_valid), tb_fe_out(40), cycle, word, rgate);
        compare(result, "eq_base_error", int'($signed(eq_base_error)), tb_fe_out(41), cycle, word,
                rgate);
        if (ag_valid)
          compare(result, "ag_erase", int'(ag_erase), tb_fe_out(12), cycle, word, rgate);
        if (eq_valid) begin
          compare(result, "eq_data", int'(eq_data), tb_fe_out(16), cycle, word, rgate);
          compare(result, "eq_ideal", int'(eq_ideal), tb_fe_out(17), cycle, word, rgate);
          compare(result, "eq_dec", int'(eq_dec), tb_fe_out(18), cycle, word, rgate);
          compare(result, "eq_erase", int'(eq_erase), tb_fe_out(19), cycle, word, rgate);
        end
        compare(result, "fe_beat_valid", int'(fe_beat_valid), tb_fe_out(24), cycle, word, rgate);
        if (fe_beat_valid) begin
          for (int j = 0; j < 4; j++)
          compare(result, $sformatf("fe_beat_data[%0d]", j), int'($signed(fe_beat_data[8*j+:8])),
                  tb_fe_out(25 + j), cycle, word, rgate);
          compare(result, "fe_beat_erase", int'(fe_beat_erase), tb_fe_out(29), cycle, word, rgate);
          compare(result, "fe_beat_index", int'(fe_beat_index), tb_fe_out(30), cycle, word, rgate);
          compare(result, "fe_beat_last", int'(fe_beat_last), tb_fe_out(31), cycle, word, rgate);
          compare(result, "fe_lead", int'(fe_lead), tb_fe_out(37), cycle, word, rgate);
        end
        compare(result, "fe_done_valid", int'(fe_done_valid), tb_fe_out(32), cycle, word, rgate);
        if (fe_done_valid) begin
          compare(result, "fe_done_status", int'(fe_done_status), tb_fe_out(33), cycle, word,
                  rgate);
          compare(result, "fe_done_backup", int'(fe_done_backup), tb_fe_out(34), cycle, word,
                  rgate);
          compare(result, "fe_done_ta", int'(fe_done_ta), tb_fe_out(35), cycle, word, rgate);
          compare(result, "fe_sync_err", int'(fe_sync_err), tb_fe_out(36), cycle, word, rgate);
        end
        compare(result, "tl_adj", int'({{8{tl_adj[23]}}, tl_adj}), tb_fe_out(21), cycle, word,
                rgate);
        compare(result, "tl_lock", int'(tl_lock), tb_fe_out(22), cycle, word, rgate);
        compare(result, "tl_freq", int'({{16{tl_freq[15]}}, tl_freq}), tb_fe_out(23), cycle, word,
                rgate);
      end

      // Record the NCO instants of this cycle
      if (u_interp.u_main.gate1_reg) begin
        int k = 0;
        for (int j = 0; j < 4; j++) begin
          if (u_interp.u_main.below[j]) begin
            real t_samples;
            real bit_time;
            int  bit_index = int'(u_interp.u_main.count) + j;
            case (j)
              0: t_samples = real'(u_interp.u_main.t0) / NCO_ONE;
              1: t_samples = real'(u_interp.u_main.t1) / NCO_ONE;
              2: t_samples = real'(u_interp.u_main.t2) / NCO_ONE;
              default: t_samples = real'(u_interp.u_main.t3) / NCO_ONE;
            endcase
            bit_time = (4.0 * (cycle - NCO_OFFSET) + t_samples + phase) / period;
            if (!instant_time.exists(bit_index)) instant_time[bit_index] = bit_time;
            if (trace_seed == seed && bit_index % 4 == 0)
              $display(
                  "tb_timing: trace bit %0d phase %0.3f adj %0d lock %0d",
                  bit_index,
                  bit_time - LEAD_BITS - GATE_BITS - bit_index,
                  $signed(
                      tl_adj
                  ),
                  tl_lock
              );
            if (bit_index >= PRE_BITS - GATE_BITS && bit_index < PRE_BITS - GATE_BITS + MARK_BITS)
              sync_phase.push_back(bit_time);
            if (bit_index >= TRACK_FIRST && bit_index < code_first - LEAD_BITS + data_bits - 40) begin
              track_phase.push_back(bit_time);
              ref_sum_cos += $cos(6.283185307 * bit_time);
              ref_sum_sin += $sin(6.283185307 * bit_time);
            end
            k++;
          end
        end
        count_hist[k]++;
        if (!u_interp.u_main.start1_reg && u_interp.u_main.pos_reg == 0) edge_hits++;
      end else begin
        count_hist[0]++;
      end

      // Check the codeword samples against the written bits
      if (fe_beat_valid) begin
        for (int j = 0; j < 4; j++) begin
          int b = 4 * int'(fe_beat_index) + j;
          int ideal = 0;
          if (b >= 8 && b < data_bits) begin
            for (int i = 0; i < 5; i++) ideal += target_taps[i] * (2 * bits[code_first+b-i] - 1);
            if (ideal >= 32 || ideal <= -32) begin
              judged++;
              if ((ideal > 0) == ($signed(fe_beat_data[8*j+:8]) > 0)) agree++;
              if (b < HEAD_BITS) begin
                head_judged++;
                if ((ideal > 0) == ($signed(fe_beat_data[8*j+:8]) > 0)) head_agree++;
              end
            end
          end
        end
      end

      // Note the ZPS reports, the lock and the interpolator output
      if (ip_zps_valid) begin
        result.zps_bit = int'(ip_zps_bit);
        result.zps_freq = int'($signed(ip_zps_freq));
        result.zps_cycle = cycle;
        result.zps_pulses++;
      end
      if (with_model && tb_fe_out(7) != 0) result.model_zps_cycle = cycle;
      if (tl_lock) result.locked = 1;
      if (trace_ip) ip_trace.push_back(ip_valid ? longint'({1'b1, ip_data}) : 64'd0);

      // Accumulate the equalizer error by position window
      if (eq_gate && !eq_gate_seen) eq_position = 0;
      eq_gate_seen = eq_gate;
      if (eq_valid && eq_gate) begin
        int window = eq_position / ERR_WINDOW;
        if (window < ERR_WINDOWS && eq_position >= 2 * PRE_BITS) begin
          for (int j = 0; j < 4; j++) begin
            real e = real'($signed(eq_data[8*j+:8])) - real'($signed(eq_ideal[8*j+:8]));
            result.err_sum[window] += e * e;
          end
          result.err_count[window] += 4;
        end
        if (run_length > 0 && eq_position >= CODE_POSITION + run_first + run_length + 64
            && eq_position < CODE_POSITION + data_bits) begin
          for (int j = 0; j < 4; j++) begin
            real e = real'($signed(eq_data[8*j+:8])) - real'($signed(eq_ideal[8*j+:8]));
            result.after_sum += e * e;
          end
          result.after_count += 4;
        end
        if (eq_position < acq_len)
          for (int j = 0; j < 4; j++) decision_at[eq_position+j] = int'(eq_dec[j]);
        eq_position += 4;
      end
      if (fe_done_valid && !result.done) begin
        result.done     = 1;
        result.status   = int'(fe_done_status);
        result.backup   = fe_done_backup;
        result.sync_err = int'(fe_sync_err);
      end
      @(posedge clk);
    end

    // Judge the trained decisions against the written bit each sample stands for
    for (int position = 4 * TRAIN_FIRST; position < acq_len + 3; position++) begin
      int sector_bit = position - 2;
      if (4 * (position / 4) < acq_len && decision_at.exists(
              position
          ) && instant_time.exists(
              sector_bit
          )) begin
        real t = instant_time[sector_bit];
        real fraction = t - $floor(t);
        int  written = int'($floor(t)) - eq_delay;
        if (fraction >= EDGE_BITS && fraction <= 1.0 - EDGE_BITS && written >= 0
            && written < bits.size()) begin
          result.pre_judged++;
          if (decision_at[position] == bits[written]) result.pre_agree++;
        end
      end
    end

    // Sum up the trial
    result.match = (judged > 0) ? real'(agree) / real'(judged) : 0.0;
    result.head_match = (head_judged > 0) ? real'(head_agree) / real'(head_judged) : 0.0;
    ref_phase = $atan2(ref_sum_sin, ref_sum_cos) / 6.283185307;
    result.sync_count = sync_phase.size();
    result.track_count = track_phase.size();
    foreach (sync_phase[i]) begin
      real d = wrap_half(sync_phase[i] - ref_phase);
      if (d < 0) d = -d;
      if (d > result.worst_sync) result.worst_sync = d;
    end
    foreach (track_phase[i]) begin
      real d = wrap_half(track_phase[i] - ref_phase);
      if (d < 0) d = -d;
      if (d > result.worst_track) result.worst_track = d;
    end
  endtask

  // Sync found at its first opportunity, at the right position
  function automatic bit first_opportunity(input trial_t result);
    return !result.hung && result.done && result.status == 0 && !result.backup
        && result.match >= MATCH_MIN;
  endfunction

  // Lock and tracking trials at one noise level
  task automatic test_lock(input string name, input real snr, input int trials);
    int steps[4] = '{17873, 20480, 26214, 43691};
    real offsets[3] = '{-0.003, 0.0, 0.003};
    int bad = 0;
    string why = "";
    for (int trial = 0; trial < trials; trial++) begin
      trial_t r;
      int step = steps[trial%4];
      real offset = offsets[(trial/4)%3];
      real phase = real'($urandom_range(0, 999)) / 1000.0 * real'(step) / 16384.0;
      run_trial(2000 + trial, step, offset, phase, snr, LOCK_DATA_BITS, 0, r);
      $display(
          "tb_timing: %s trial %0d STEP %0d offset %0.4f phase %0.3f: mark phase error %0.3f, tracking error %0.3f bit, sync %0s",
          name, trial, step, offset, phase, r.worst_sync, r.worst_track, first_opportunity(r
          ) ? "first opportunity" : $sformatf
          ("missed (status %0d backup %0d mismatches %0d match %0.2f)", r.status, r.backup,
           r.sync_err, r.match));
      if (r.hung || r.sync_count != MARK_BITS || r.worst_sync > SYNC_TOL_BITS
          || r.track_count == 0 || r.worst_track > TRACK_TOL_BITS) begin
        if (bad == 0) why = $sformatf("first failure trial %0d", trial);
        bad++;
      end
    end
    report(name, bad == 0, $sformatf(
           "%0d of %0d trials within %0.2f bit at the mark and %0.2f bit tracking %s",
           trials - bad,
           trials,
           SYNC_TOL_BITS,
           TRACK_TOL_BITS,
           why
           ));
  endtask

  // Equalizer and timing loop together on one long noiseless sector with adaptation on
  task automatic test_drift(input string name, input int step, input int mu);
    trial_t r;
    real first_rms;
    real last_rms;
    int last;
    int saved_mu = eq_mu;
    bit saved_freeze = eq_freeze;
    string windows = "";
    eq_mu = mu;
    eq_freeze = $test$plusargs("drift_freeze");
    run_trial(5000, step, 0.0, 0.3, NOISELESS, DRIFT_BITS, 0, r);
    eq_mu = saved_mu;
    eq_freeze = saved_freeze;
    last = 0;
    for (int w = 0; w < ERR_WINDOWS; w++) begin
      if (r.err_count[w] > 0) begin
        windows = {windows, $sformatf(" %0.2f", $sqrt(r.err_sum[w] / r.err_count[w]))};
        last = w;
      end
    end
    first_rms = (r.err_count[0] > 0) ? $sqrt(r.err_sum[0] / r.err_count[0]) : 0.0;
    last_rms  = (r.err_count[last] > 0) ? $sqrt(r.err_sum[last] / r.err_count[last]) : 0.0;
    $display("tb_timing: %s EQ_MU %0d, error rms per %0d positions:%s, tracking error %0.3f bit",
             name, mu, ERR_WINDOW, windows, r.worst_track);
    report(name,
           !r.hung && last > 0 && last_rms <= 1.25 * first_rms + 0.25
           && r.worst_track <= TRACK_TOL_BITS,
           $sformatf(
           "error rms %0.2f in the first window and %0.2f in the last, tracking error %0.3f bit",
           first_rms,
           last_rms,
           r.worst_track
           ));
  endtask

  // A zero run like the 4 KiB pad, on a noiseless sector with adaptation on. The DC loop is
  // off, as in the zones of a channel that carries DC.
  task automatic test_pad(input string name, input int step);
    trial_t r;
    real first_rms;
    real after_rms;
    int saved_mu = eq_mu;
    eq_mu = 4;
    dc_shift = 0;
    agc_shift = pad_agc_shift;
    run_first = PAD_FIRST;
    run_length = PAD_BITS;
    run_trial(5100, step, 0.0, 0.3, NOISELESS, DRIFT_BITS, 0, r);
    run_first = 0;
    run_length = 0;
    dc_shift = 8;
    agc_shift = 4;
    eq_mu = saved_mu;
    first_rms = (r.err_count[0] > 0) ? $sqrt(r.err_sum[0] / r.err_count[0]) : 0.0;
    after_rms = (r.after_count > 0) ? $sqrt(r.after_sum / r.after_count) : 0.0;
    $display(
        "tb_timing: %s STEP %0d, error rms %0.2f at the start and %0.2f after the run, tracking error %0.3f bit",
        name, step, first_rms, after_rms, r.worst_track);
    report(name,
           !r.hung && r.after_count > 0 && after_rms <= 1.25 * first_rms + 0.25
           && r.worst_track <= TRACK_TOL_BITS,
           $sformatf(
           "error rms %0.2f at the start and %0.2f after a %0d-bit zero run, tracking error %0.3f bit",
           first_rms,
           after_rms,
           PAD_BITS,
           r.worst_track
           ));
  endtask

  // Bit-exact comparison against the front-end model
  task automatic test_bitexact(input string name, input int trials);
    int steps[4] = '{17873, 20480, 26214, 43691};
    int bad = 0;
    string first = "";
    for (int trial = 0; trial < trials; trial++) begin
      trial_t r;
      int step = steps[trial%4];
      real phase = real'($urandom_range(0, 999)) / 1000.0 * real'(step) / 16384.0;
      run_trial(3000 + trial, step, 0.003, phase, snr_db, LOCK_DATA_BITS, 1, r);
      $display("tb_timing: %s trial %0d STEP %0d: %0d mismatches", name, trial, step, r.mismatches);
      if (r.mismatches != 0 || r.hung) begin
        if (bad == 0) first = $sformatf("trial %0d %s", trial, r.first_mismatch);
        bad++;
      end
    end
    report(name, bad == 0, (bad == 0) ? $sformatf("%0d trials", trials) : $sformatf(
           "%0d of %0d trials differ, first at %s", bad, trials, first));
  endtask

  // Mark at the right place, judged on the first codeword bits only
  function automatic bit mark_placed(input trial_t result);
    return !result.hung && result.done && result.status == 0 && !result.backup
        && result.head_match >= MATCH_MIN;
  endfunction

  // First-opportunity sync rate at one zone rate
  task automatic test_sync(input string name, input int step, input real snr);
    int found = 0;
    int placed = 0;
    for (int trial = 0; trial < sync_trials; trial++) begin
      trial_t r;
      real offset = (trial % 2 == 0) ? 0.003 : -0.003;
      real phase = real'($urandom_range(0, 9999)) / 10000.0 * real'(step) / 16384.0;
      run_trial(10000 * step + trial, step, offset, phase, snr, CODE_BITS, 0, r);
      if (mark_placed(r)) placed++;
      if (first_opportunity(r)) begin
        found++;
      end else begin
        $display(
            "tb_timing: %s miss trial %0d offset %0.4f phase %0.4f: done %0d status %0d backup %0d mismatches %0d codeword match %0.2f, correction at bit %0d, mark phase error %0.3f bit",
            name, trial, offset, phase, r.done, r.status, r.backup, r.sync_err, r.match, r.zps_bit,
            r.worst_sync);
      end
      if (trial % 250 == 249)
        $display("tb_timing: %s %0d trials, %0d found", name, trial + 1, found);
    end
    report(name, real'(found) >= SYNC_RATE_MIN * real'(sync_trials), $sformatf(
           "found at the first opportunity in %0d of %0d trials at %0.1f dB, %0d with the mark in place",
           found,
           sync_trials,
           snr,
           placed
           ));
  endtask

  // A long codeword on the tanh channel at 24 dB that slipped from about bit 860 with the
  // equalizer accumulators loaded exactly on a step, bit-exact with the model and found at
  // the first opportunity with its codeword intact. Its data come from their own sequence, so
  // the trial is the same wherever it runs.
  task automatic test_slip(input string name, input int step);
    trial_t r;
    int saved_seed = data_seed;
    real phase = real'(SLIP_PHASE_STEPS) / 10000.0 * real'(step) / 16384.0;
    nb = SLIP_NB;
    data_seed = SLIP_DATA_SEED;
    run_trial(SLIP_SEED, step, SLIP_OFFSET, phase, SLIP_SNR_DB, 384 * SLIP_NB, 1, r);
    nb = NB;
    data_seed = saved_seed;
    $display("tb_timing: %s STEP %0d at %0.1f dB: %0d model mismatches, codeword match %0.3f, sync %0s",
             name, step, SLIP_SNR_DB, r.mismatches, r.match, first_opportunity(r) ?
             "at the first opportunity" : "missed");
    report(name, !r.hung && r.mismatches == 0 && first_opportunity(r), (r.mismatches != 0) ?
           $sformatf("%0d model mismatches, first at %s", r.mismatches, r.first_mismatch) :
           $sformatf("status %0d backup %0d, codeword match %0.3f over %0d bits", r.status,
                     r.backup, r.match, 384 * SLIP_NB));
  endtask

  // Trained preamble decisions with PR(12321) on the tanh channel, bit-exact and against the
  // written preamble
  task automatic test_preamble(input string name, input int step, input real snr, input int trials);
    int bad = 0;
    int good = 0;
    int agree = 0;
    int judged = 0;
    real worst = 1.0;
    string first = "";
    set_channel(0);
    for (int trial = 0; trial < trials; trial++) begin
      trial_t r;
      real offset = (trial % 2 == 0) ? 0.003 : -0.003;
      real spread = 0.5 + 0.6180339887 * real'(trial);
      real phase = (spread - $floor(spread)) * real'(step) / 16384.0;
      real share;
      run_trial(6000 + trial, step, offset, phase, snr, CODE_BITS, 1, r);
      share = (r.pre_judged > 0) ? real'(r.pre_agree) / real'(r.pre_judged) : 0.0;
      $display(
          "tb_timing: %s trial %0d offset %0.4f phase %0.4f: %0d of %0d trained decisions agree with the preamble, %0d model mismatches",
          name, trial, offset, phase, r.pre_agree, r.pre_judged, r.mismatches);
      if (r.mismatches != 0 || r.hung) begin
        if (bad == 0) first = $sformatf("trial %0d %s", trial, r.first_mismatch);
        bad++;
      end
      if (r.pre_judged > 0 && share >= PRE_AGREE_MIN) good++;
      if (share < worst) worst = share;
      agree += r.pre_agree;
      judged += r.pre_judged;
    end
    report(name, bad == 0 && real'(good) >= PRE_TRIAL_SHARE * real'(trials), (bad != 0) ? $sformatf(
           "%0d of %0d trials differ from the model, first at %s", bad, trials, first) : $sformatf(
           "%0d of %0d trials with at least %0.0f%% of the trained decisions agreeing (%0d of %0d overall, worst trial %0.3f) at %0.1f dB",
           good,
           trials,
           100.0 * PRE_AGREE_MIN,
           agree,
           judged,
           worst,
           snr
           ));
  endtask

  // Tests named by +only=name1,name2 run alone, all of them otherwise
  string only = "";

  function automatic bit selected(input string name);
    string list;
    int start;
    if (only == "") return 1;
    list  = {only, ","};
    start = 0;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        if (list.substr(start, i - 1) == name) return 1;
        start = i + 1;
      end
    end
    return 0;
  endfunction

  `include "dv/tb_timing/tb_timing_extra.svh"
  `include "dv/tb_timing/tb_timing_target.svh"
  `include "dv/tb_timing/tb_timing_zps.svh"

  initial begin
    $display("tb_timing: start");
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("kp_acq=%d", kp_acq));
    void'($value$plusargs("ki_acq=%d", ki_acq));
    void'($value$plusargs("kp_trk=%d", kp_trk_arg));
    void'($value$plusargs("ki_trk=%d", ki_trk_arg));
    void'($value$plusargs("sync_trials=%d", sync_trials));
    void'($value$plusargs("acq_len=%d", acq_len));
    void'($value$plusargs("mrk_len=%d", mrk_len));
    void'($value$plusargs("sync_tol=%d", sync_tol));
    void'($value$plusargs("pad_agc_shift=%d", pad_agc_shift));
    void'($value$plusargs("show=%d", show_mismatches));
    void'($value$plusargs("trace=%d", trace_seed));
    void'($value$plusargs("eq_mu=%d", eq_mu));
    if ($test$plusargs("eq_freeze")) eq_freeze = 1;
    void'($value$plusargs("only=%s", only));

    set_channel(0);
    if (selected("bitexact")) test_bitexact("bitexact", 4);
    if (selected("lock_noiseless")) test_lock("lock_noiseless", NOISELESS, 24);
    if (selected("lock_noisy")) test_lock("lock_noisy", snr_db, 24);
    if (selected("lms_drift")) test_drift("lms_drift", 17873, 4);
    if (selected("pad_run")) test_pad("pad_run", 17873);
    run_first  = 300;
    run_length = 200;
    if (selected("bitexact_run")) test_bitexact("bitexact_run", 4);
    run_first  = 0;
    run_length = 0;

    set_channel(1);
    if (selected("bitexact_eepr4")) test_bitexact("bitexact_eepr4", 4);
    if (selected("sync_2g2")) test_sync("sync_2g2", 17873, snr_db);
    if (selected("sync_1g5")) test_sync("sync_1g5", 26214, snr_db);
    if (selected("sync_0g9")) test_sync("sync_0g9", 43691, snr_db);

    // Repeat at the reference noise of the zone table
    if (selected("sync_2g2_20db")) test_sync("sync_2g2_20db", 17873, ZONE_SNR_DB);
    if (selected("sync_1g5_20db")) test_sync("sync_1g5_20db", 26214, ZONE_SNR_DB);
    if (selected("sync_0g9_20db")) test_sync("sync_0g9_20db", 43691, ZONE_SNR_DB);

    if (selected("reset_mid_sector")) test_reset_mid_sector("reset_mid_sector", 17873);
    if (selected("sync_err_all_mismatch"))
      test_sync_err_all_mismatch("sync_err_all_mismatch", 17873);

    // Last, so that its draws leave the earlier trials as they were
    if (selected("preamble_pr12321"))
      test_preamble("preamble_pr12321", 17873, ZONE_SNR_DB, PRE_TRIALS);

    // Frequency acquisition and the mark gear, last for the same reason
    if (selected("freq_acq_worst_phase")) test_freq_acquisition("freq_acq_worst_phase", snr_db);
    set_channel(1);
    if (selected("bitexact_gear")) begin
      int saved = mrk_len;
      mrk_len = 2;
      test_bitexact("bitexact_gear", 4);
      mrk_len = saved;
    end
    // Baseline loop beside the mean loop, and the LMS gear from gated beat 32, after every
    // other trial for the same reason
    set_channel(0);
    blc_shift = 5;
    eq_gear   = 2;
    eq_glen   = 1;
    if (selected("bitexact_adapt")) test_bitexact("bitexact_adapt", 4);

    // Sync on the tanh channel at the reference noise, after every other trial for the same
    // reason
    blc_shift = 0;
    eq_gear   = 0;
    eq_glen   = 0;
    if (selected("sync_tanh_2g2_20db")) test_sync("sync_tanh_2g2_20db", 17873, ZONE_SNR_DB);
    if (selected("sync_tanh_1g5_20db")) test_sync("sync_tanh_1g5_20db", 26214, ZONE_SNR_DB);
    if (selected("sync_tanh_0g9_20db")) test_sync("sync_tanh_0g9_20db", 43691, ZONE_SNR_DB);
    if (selected("slip_tanh_24db")) test_slip("slip_tanh_24db", 17873);

    // MR-asymmetry correction and the loaded target, after every other trial for the same
    // reason
    if (selected("bitexact_mra")) test_mra("bitexact_mra");
    if (selected("bitexact_loaded")) test_loaded("bitexact_loaded");
    if (selected("zps_gate_fall")) test_zps_gate_fall("zps_gate_fall");

    $display(
        "tb_timing: instants per cycle 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d, instants on a cycle edge %0d",
        count_hist[0], count_hist[1], count_hist[2], count_hist[3], count_hist[4], edge_hits);
    if (selected("instants"))
      report("instants", count_hist[4] > 0 && count_hist[0] > 0 && edge_hits > 0, $sformatf(
             "four-instant cycles %0d, empty cycles %0d, instants on a cycle edge %0d",
             count_hist[4],
             count_hist[0],
             edge_hits
             ));
    $display("tb_timing: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_timing: failures");
    $finish;
  end

endmodule
