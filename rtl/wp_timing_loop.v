// Timing loop
`include "wp_defs.vh"

module wp_timing_loop (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire                   eq_valid,
    input  wire [ `WP_BEAT_W-1:0] eq_data,
    input  wire [ `WP_BEAT_W-1:0] eq_ideal,
    input  wire [  `WP_LANES-1:0] eq_erase,
    input  wire [  `WP_LANES-1:0] eq_dec,
    input  wire                   eq_gate,
    input  wire                   ip_zps_valid,
    input  wire [           15:0] ip_zps_bit,
    input  wire [  `WP_NCO_W-1:0] ip_zps_freq,
    output wire [  `WP_NCO_W-1:0] tl_adj,
    output wire                   tl_lock,
    output wire [           15:0] tl_freq
);

  localparam LANES = `WP_LANES;
  localparam SMP_W = `WP_SMP_W;
  localparam NCO_W = `WP_NCO_W;
  localparam GAIN_W = 4;
  localparam LEN_W = 8;
  localparam MARK_W = 4;
  localparam END_W = 11;
  localparam MARK_UNIT = 6;
  localparam POS_W = 17;
  localparam PROD_W = 16;
  localparam PAIR_W = 18;
  localparam ERR_W = 19;
  localparam SCALE_W = 6;
  localparam SCALE_LSB = 10;
  localparam SCALED_W = ERR_W + SCALE_W;
  localparam PROP_SHIFT = 4;
  localparam WIDE_W = SCALED_W + PROP_SHIFT;
  localparam FREQ_W = 16;
  localparam FREQ_SHIFT = 5;
  localparam [POS_W-1:0] GUARD = 17'd12;
  localparam QUIET_W = 16;

  /* verilator lint_off UNUSEDSIGNAL */
  // The settings record carries the fields of every front-end unit.
  wire [`WP_FECFG_W-1:0] cfg = fe_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAIN_W-1:0] cfg_kp_acq = cfg[`WP_F_KP_ACQ_LSB+:GAIN_W];
  wire [GAIN_W-1:0] cfg_ki_acq = cfg[`WP_F_KI_ACQ_LSB+:GAIN_W];
  wire [GAIN_W-1:0] cfg_kp_trk = cfg[`WP_F_KP_TRK_LSB+:GAIN_W];
  wire [GAIN_W-1:0] cfg_ki_trk = cfg[`WP_F_KI_TRK_LSB+:GAIN_W];
  wire [LEN_W-1:0] cfg_acq_len = cfg[`WP_F_ACQ_LEN_LSB+:LEN_W];
  wire [MARK_W-1:0] cfg_mrk_len = cfg[`WP_F_MRK_LEN_LSB+:MARK_W];
  wire [SCALE_W-1:0] cfg_scale = cfg[`WP_F_STEP_LSB+SCALE_LSB+:SCALE_W];
  wire [      END_W-1:0] cfg_mark_end = {{(END_W - LEN_W) {1'b0}}, cfg_acq_len}
                                        + {1'b0, cfg_mrk_len, {MARK_UNIT{1'b0}}};

  // Detect the gate edges and load the settings
  reg gate_prev_reg;
  wire rise = eq_gate & ~gate_prev_reg;
  wire fall = ~eq_gate & gate_prev_reg;
  wire restart = rise | fall;
  reg [GAIN_W-1:0] kp_acq_reg;
  reg [GAIN_W-1:0] ki_acq_reg;
  reg [GAIN_W-1:0] kp_trk_reg;
  reg [GAIN_W-1:0] ki_trk_reg;
  reg [LEN_W-1:0] acq_len_reg;
  reg [END_W-1:0] mark_end_reg;
  reg [SCALE_W-1:0] scale_reg;
  wire [GAIN_W-1:0] kp_acq = rise ? cfg_kp_acq : kp_acq_reg;
  wire [GAIN_W-1:0] ki_acq = rise ? cfg_ki_acq : ki_acq_reg;
  wire [GAIN_W-1:0] kp_trk = rise ? cfg_kp_trk : kp_trk_reg;
  wire [GAIN_W-1:0] ki_trk = rise ? cfg_ki_trk : ki_trk_reg;
  wire [LEN_W-1:0] acq_len = rise ? cfg_acq_len : acq_len_reg;
  wire [END_W-1:0] mark_end = rise ? cfg_mark_end : mark_end_reg;
  wire [SCALE_W-1:0] scale = rise ? cfg_scale : scale_reg;

  // Count the positions of the sector
  reg [POS_W-1:0] pos_reg;
  wire [POS_W-1:0] pos = rise ? {POS_W{1'b0}} : pos_reg;
  wire beat = eq_valid & eq_gate;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg <= 1'b0;
      kp_acq_reg    <= {GAIN_W{1'b0}};
      ki_acq_reg    <= {GAIN_W{1'b0}};
      kp_trk_reg    <= {GAIN_W{1'b0}};
      ki_trk_reg    <= {GAIN_W{1'b0}};
      acq_len_reg   <= {LEN_W{1'b0}};
      mark_end_reg  <= {END_W{1'b0}};
      scale_reg     <= {SCALE_W{1'b0}};
      pos_reg       <= {POS_W{1'b0}};
    end else begin
      gate_prev_reg <= eq_gate;
      kp_acq_reg    <= kp_acq;
      ki_acq_reg    <= ki_acq;
      kp_trk_reg    <= kp_trk;
      ki_trk_reg    <= ki_trk;
      acq_len_reg   <= acq_len;
      mark_end_reg  <= mark_end;
      scale_reg     <= scale;
      if (beat && pos != {{(POS_W - 2) {1'b1}}, 2'b00}) begin
        pos_reg <= pos + 17'd4;
      end else begin
        pos_reg <= pos;
      end
    end
  end

  // Take the start values of the sector
  reg              lock_reg;
  reg  [POS_W-1:0] start_pos_reg;
  wire             load = ip_zps_valid & eq_gate & (~lock_reg | rise);

  // Keep the previous sample
  reg  [SMP_W-1:0] last_data_reg;
  reg  [SMP_W-1:0] last_ideal_reg;
  reg              last_erase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_data_reg  <= {SMP_W{1'b0}};
      last_ideal_reg <= {SMP_W{1'b0}};
      last_erase_reg <= 1'b0;
    end else if (eq_valid) begin
      last_data_reg  <= eq_data[3*SMP_W+:SMP_W];
      last_ideal_reg <= eq_ideal[3*SMP_W+:SMP_W];
      last_erase_reg <= eq_erase[LANES-1];
    end
  end

  // Quiet beat: no transition in the decisions of this eq beat and the three before
  // On a long run the settling channel response still moves the samples, which the detector
  // would read as a phase error, so a run is treated like an erasure.
  wire quiet;

  wp_quiet #(
      .LANES  (LANES),
      .QUIET_W(QUIET_W)
  ) u_quiet (
      .clk      (clk),
      .rst_n    (rst_n),
      .dec_valid(eq_valid),
      .dec_bits (eq_dec),
      .quiet    (quiet)
  );

  // Select the beats the detector runs on
  wire active = beat && lock_reg && (pos >= start_pos_reg + GUARD);
  wire held = (|eq_erase) | last_erase_reg | quiet;
  wire acquire = pos < {{(POS_W - LEN_W) {1'b0}}, acq_len};
  wire mark = pos < {{(POS_W - END_W) {1'b0}}, mark_end};

  // Form the detector products
  wire [SMP_W*(LANES+1)-1:0] data_all = {eq_data, last_data_reg};
  wire [SMP_W*(LANES+1)-1:0] ideal_all = {eq_ideal, last_ideal_reg};
  reg [PROD_W*LANES-1:0] early_reg;
  reg [PROD_W*LANES-1:0] late_reg;

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_ted
      wire signed [ SMP_W-1:0] data_now = data_all[(g+1)*SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] data_prev = data_all[g*SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] ideal_now = ideal_all[(g+1)*SMP_W+:SMP_W];
      wire signed [ SMP_W-1:0] ideal_prev = ideal_all[g*SMP_W+:SMP_W];
      wire signed [PROD_W-1:0] early = data_now * ideal_prev;
      wire signed [PROD_W-1:0] late = data_prev * ideal_now;

      always @(posedge clk) begin
        early_reg[g*PROD_W+:PROD_W] <= early;
        late_reg[g*PROD_W+:PROD_W]  <= late;
      end
    end
  endgenerate

  // Sum the detector terms
  reg signed [PAIR_W-1:0] pair_low_reg;
  reg signed [PAIR_W-1:0] pair_high_reg;

  always @(posedge clk) begin
    pair_low_reg <= sext_prod(
        early_reg[0+:PROD_W]
    ) - sext_prod(
        late_reg[0+:PROD_W]
    ) + sext_prod(
        early_reg[PROD_W+:PROD_W]
    ) - sext_prod(
        late_reg[PROD_W+:PROD_W]
    );
    pair_high_reg <= sext_prod(
        early_reg[2*PROD_W+:PROD_W]
    ) - sext_prod(
        late_reg[2*PROD_W+:PROD_W]
    ) + sext_prod(
        early_reg[3*PROD_W+:PROD_W]
    ) - sext_prod(
        late_reg[3*PROD_W+:PROD_W]
    );
  end

  // Scale the detector output by the bit period
  // Every beat that reaches the filter started after the gate edge that loaded
  // the scale, so the register needs no pipeline copy.
  wire signed [ERR_W-1:0] err_sum = {pair_low_reg[PAIR_W-1], pair_low_reg}
                                    + {pair_high_reg[PAIR_W-1], pair_high_reg};
  wire signed [SCALED_W-1:0] err_scaled = err_sum * $signed({1'b0, scale_reg});
  reg signed [SCALED_W-1:0] err_reg;

  always @(posedge clk) begin
    err_reg <= err_scaled;
  end

  // Shift the gears
  // The mark gear doubles the proportional and quadruples the integral gain
  // of tracking, so the damping stays that of the tracking gains.
  wire [GAIN_W-1:0] kp_mark = (kp_trk == {GAIN_W{1'b0}}) ? {GAIN_W{1'b0}} : kp_trk - 1'b1;
  wire [GAIN_W-1:0] ki_mark = (ki_trk < 4'd2) ? {GAIN_W{1'b0}} : ki_trk - 4'd2;
  reg  [GAIN_W-1:0] kp_gear;
  reg  [GAIN_W-1:0] ki_gear;

  always @(*) begin
    if (acquire) begin
      kp_gear = kp_acq;
      ki_gear = ki_acq;
    end else if (mark) begin
      kp_gear = kp_mark;
      ki_gear = ki_mark;
    end else begin
      kp_gear = kp_trk;
      ki_gear = ki_trk;
    end
  end

  // Scale by the loop gains
  reg [GAIN_W-1:0] kp_reg;
  reg [GAIN_W-1:0] ki_reg;
  reg [GAIN_W-1:0] kp_stage_reg[0:1];
  reg [GAIN_W-1:0] ki_stage_reg[0:1];

  always @(posedge clk) begin
    kp_stage_reg[0] <= kp_gear;
    ki_stage_reg[0] <= ki_gear;
    kp_stage_reg[1] <= kp_stage_reg[0];
    ki_stage_reg[1] <= ki_stage_reg[0];
    kp_reg          <= kp_stage_reg[1];
    ki_reg          <= ki_stage_reg[1];
  end

  wire signed [WIDE_W-1:0] err_wide = {err_reg, {PROP_SHIFT{1'b0}}};
  wire signed [WIDE_W-1:0] err_long = {{PROP_SHIFT{err_reg[SCALED_W-1]}}, err_reg};
  wire signed [WIDE_W-1:0] prop_wide = err_wide >>> kp_reg;
  wire signed [WIDE_W-1:0] int_wide = err_long >>> ki_reg;

  // Round the integral step half up by adding the first bit shifted out
  wire [GAIN_W:0] round_index = {1'b0, ki_reg} - 1'b1;
  wire int_round = (ki_reg != {GAIN_W{1'b0}}) && err_reg[round_index];
  wire signed [NCO_W-1:0] prop_step = sat_nco(prop_wide);

  // Pipeline valid chain
  reg [2:0] active_reg;
  reg [2:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 3'd0;
      held_reg   <= 3'd0;
    end else begin
      active_reg <= {active_reg[1:0], active} & {3{~restart}};
      held_reg   <= {held_reg[1:0], held};
    end
  end

  // Integrate and hold the proportional term
  // The gain shift and the integration share one stage to save a cycle of
  // loop delay.
  reg signed [NCO_W-1:0] freq_reg;
  reg signed [NCO_W-1:0] prop_reg;
  wire signed [WIDE_W-1:0] freq_sum = {{(WIDE_W - NCO_W) {freq_reg[NCO_W-1]}}, freq_reg} + int_wide
                                      + {{(WIDE_W - 1) {1'b0}}, int_round};

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg      <= 1'b0;
      start_pos_reg <= {POS_W{1'b0}};
      freq_reg      <= {NCO_W{1'b0}};
      prop_reg      <= {NCO_W{1'b0}};
    end else if (load) begin
      lock_reg      <= 1'b1;
      start_pos_reg <= {1'b0, ip_zps_bit};
      freq_reg      <= ip_zps_freq;
      prop_reg      <= {NCO_W{1'b0}};
    end else if (restart) begin
      lock_reg <= 1'b0;
      freq_reg <= {NCO_W{1'b0}};
      prop_reg <= {NCO_W{1'b0}};
    end else if (active_reg[2]) begin
      if (held_reg[2]) begin
        prop_reg <= {NCO_W{1'b0}};
      end else begin
        prop_reg <= prop_step;
        freq_reg <= sat_nco(freq_sum);
      end
    end
  end

  // Drive the interpolator
  wire signed [   NCO_W:0] adj_sum = {freq_reg[NCO_W-1], freq_reg} + {prop_reg[NCO_W-1], prop_reg};
  reg         [ NCO_W-1:0] adj_reg;
  reg         [FREQ_W-1:0] freq_out_reg;
  wire signed [ NCO_W-1:0] freq_scaled = freq_reg >>> FREQ_SHIFT;

  wire signed [ NCO_W-1:0] zps_scaled = $signed(ip_zps_freq) >>> FREQ_SHIFT;

  // Show a load or a clear in the next cycle, ahead of the filter path
  always @(posedge clk) begin
    if (!rst_n) begin
      adj_reg      <= {NCO_W{1'b0}};
      freq_out_reg <= {FREQ_W{1'b0}};
    end else if (load) begin
      adj_reg      <= ip_zps_freq;
      freq_out_reg <= sat_freq(zps_scaled);
    end else if (restart) begin
      adj_reg <= {NCO_W{1'b0}};
    end else begin
      adj_reg <= sat_nco({{(WIDE_W - NCO_W - 1) {adj_sum[NCO_W]}}, adj_sum});
      if (lock_reg) begin
        freq_out_reg <= sat_freq(freq_scaled);
      end
    end
  end

  assign tl_adj  = adj_reg;
  assign tl_lock = lock_reg;
  assign tl_freq = freq_out_reg;

  function automatic signed [PAIR_W-1:0] sext_prod;
    input [PROD_W-1:0] value;
    begin
      sext_prod = {{(PAIR_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  function automatic [NCO_W-1:0] sat_nco;
    input signed [WIDE_W-1:0] value;
    begin
      if (value > $signed({{(WIDE_W - NCO_W + 1) {1'b0}}, {(NCO_W - 1) {1'b1}}})) begin
        sat_nco = {1'b0, {(NCO_W - 1) {1'b1}}};
      end else if (value < $signed({{(WIDE_W - NCO_W + 1) {1'b1}}, {(NCO_W - 1) {1'b0}}})) begin
        sat_nco = {1'b1, {(NCO_W - 1) {1'b0}}};
      end else begin
        sat_nco = value[NCO_W-1:0];
      end
    end
  endfunction

  function automatic [FREQ_W-1:0] sat_freq;
    input signed [NCO_W-1:0] value;
    begin
      if (value > $signed({{(NCO_W - FREQ_W + 1) {1'b0}}, {(FREQ_W - 1) {1'b1}}})) begin
        sat_freq = {1'b0, {(FREQ_W - 1) {1'b1}}};
      end else if (value < $signed({{(NCO_W - FREQ_W + 1) {1'b1}}, {(FREQ_W - 1) {1'b0}}})) begin
        sat_freq = {1'b1, {(FREQ_W - 1) {1'b0}}};
      end else begin
        sat_freq = value[FREQ_W-1:0];
      end
    end
  endfunction

endmodule
