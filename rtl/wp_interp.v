// Interpolator
`include "wp_defs.vh"

module wp_interp (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`WP_FECFG_W-1:0] fe_cfg,
    input  wire [ `WP_BEAT_W-1:0] cnd_data,
    input  wire [  `WP_LANES-1:0] cnd_erase,
    input  wire                   cnd_gate,
    input  wire [  `WP_NCO_W-1:0] tl_adj,
    input  wire                   tl_lock,
    output wire                   ip_valid,
    output wire [ `WP_BEAT_W-1:0] ip_data,
    output wire [  `WP_LANES-1:0] ip_erase,
    output wire                   ip_gate,
    output wire                   ip_zps_valid,
    output wire [           15:0] ip_zps_bit,
    output wire [  `WP_NCO_W-1:0] ip_zps_freq
);

  localparam LANES = `WP_LANES;
  localparam SMP_W = `WP_SMP_W;
  localparam BEAT_W = `WP_BEAT_W;
  localparam NCO_W = `WP_NCO_W;
  localparam STEP_W = `WP_F_STEP_W;
  localparam TARGET_W = `WP_TARGET_W;
  localparam S_W = 23;
  localparam SUM_W = 26;
  localparam T_W = 26;
  localparam COUNT_W = 16;
  localparam TERM_W = 18;
  localparam JUMP_W = 23;
  localparam WINDOW = 12;
  localparam FIR_DELAY = 5;
  localparam [SUM_W-1:0] S_MIN = 26'd2097152;
  localparam [SUM_W-1:0] S_MAX = 26'd8388607;
  localparam [T_W-1:0] SPAN = 26'd8388608;
  localparam signed [TERM_W-1:0] TERM_START = -18'sd55;

  /* verilator lint_off UNUSEDSIGNAL */
  // The settings record carries the fields of every front-end unit.
  wire [`WP_FECFG_W-1:0] cfg = fe_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     STEP_W-1:0] cfg_step = cfg[`WP_F_STEP_LSB+:STEP_W];
  wire [   TARGET_W-1:0] cfg_target = cfg[`WP_F_TARGET_LSB+:TARGET_W];

  // Detect the gate edge and load the settings
  reg                    gate_prev_reg;
  wire                   start = cnd_gate & ~gate_prev_reg;
  reg  [     STEP_W-1:0] step_reg;
  reg  [   TARGET_W-1:0] target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_prev_reg <= 1'b0;
      step_reg      <= {STEP_W{1'b0}};
      target_reg    <= {TARGET_W{1'b0}};
    end else begin
      gate_prev_reg <= cnd_gate;
      if (start) begin
        step_reg   <= cfg_step;
        target_reg <= cfg_target;
      end
    end
  end

  // Register the loop correction
  reg                    lock_reg;
  reg signed [NCO_W-1:0] adj_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg <= 1'b0;
      adj_reg  <= {NCO_W{1'b0}};
    end else begin
      lock_reg <= tl_lock;
      adj_reg  <= tl_adj;
    end
  end

  // Form the step
  wire                    freq_on;
  wire       [ NCO_W-1:0] zps_freq;
  wire       [STEP_W-1:0] step_used = start ? cfg_step : step_reg;
  reg signed [ NCO_W-1:0] correction;

  always @(*) begin
    if (start || !freq_on) begin
      correction = {NCO_W{1'b0}};
    end else if (lock_reg) begin
      correction = adj_reg;
    end else begin
      correction = zps_freq;
    end
  end

  wire signed [SUM_W-1:0] step_sum = $signed(
      {3'b000, step_used, 7'd0}
  ) + {{(SUM_W - NCO_W) {correction[NCO_W-1]}}, correction};
  reg [S_W-1:0] step_reg_nco;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg_nco <= S_MIN[S_W-1:0];
    end else if (step_sum < $signed(S_MIN)) begin
      step_reg_nco <= S_MIN[S_W-1:0];
    end else if (step_sum > $signed(S_MAX)) begin
      step_reg_nco <= S_MAX[S_W-1:0];
    end else begin
      step_reg_nco <= step_sum[S_W-1:0];
    end
  end

  // Stage the beat for the NCO
  reg gate1_reg;
  reg start1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate1_reg  <= 1'b0;
      start1_reg <= 1'b0;
    end else begin
      gate1_reg  <= cnd_gate;
      start1_reg <= start;
    end
  end

  // Place the instants of the beat
  reg        [  NCO_W-1:0] pos_reg;
  reg        [COUNT_W-1:0] count_reg;
  reg signed [ TERM_W-1:0] term_reg;
  wire                     jump_valid;
  wire       [ JUMP_W-1:0] jump;

  wire       [  NCO_W-1:0] pos = start1_reg ? {NCO_W{1'b0}} : pos_reg;
  wire       [    T_W-1:0] step_wide = {{(T_W - S_W) {1'b0}}, step_reg_nco};
  wire       [    T_W-1:0] jump_wide = jump_valid ? {{(T_W - JUMP_W) {1'b0}}, jump} : {T_W{1'b0}};
  wire       [    T_W-1:0] t0 = {{(T_W - NCO_W) {1'b0}}, pos};
  wire       [    T_W-1:0] t1 = t0 + step_wide;
  wire       [    T_W-1:0] t2 = t0 + {step_wide[T_W-2:0], 1'b0};
  wire       [    T_W-1:0] t3 = t1 + {step_wide[T_W-2:0], 1'b0};
  wire       [  LANES-1:0] below = {t3 < SPAN, t2 < SPAN, t1 < SPAN, t0 < SPAN};

  // Advance the NCO past the beat
  wire       [    T_W-1:0] next0 = t0 + jump_wide - SPAN;
  wire       [    T_W-1:0] next1 = t1 + jump_wide - SPAN;
  wire       [    T_W-1:0] next2 = t2 + jump_wide - SPAN;
  wire       [    T_W-1:0] next3 = t3 + jump_wide - SPAN;
  wire       [    T_W-1:0] next4 = t0 + {step_wide[T_W-3:0], 2'b00} + jump_wide - SPAN;
  // The position after a beat stays below twice the largest step.
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [    T_W-1:0] pos_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [        2:0] lanes_used;

  always @(*) begin
    casez (below)
      4'b1???: begin
        pos_next   = next4;
        lanes_used = 3'd4;
      end
      4'b01??: begin
        pos_next   = next3;
        lanes_used = 3'd3;
      end
      4'b001?: begin
        pos_next   = next2;
        lanes_used = 3'd2;
      end
      4'b0001: begin
        pos_next   = next1;
        lanes_used = 3'd1;
      end
      default: begin
        pos_next   = next0;
        lanes_used = 3'd0;
      end
    endcase
  end

  wire [COUNT_W-1:0] count = start1_reg ? {COUNT_W{1'b0}} : count_reg;
  wire signed [TERM_W-1:0] term = start1_reg ? TERM_START : term_reg;

  // Lane instants
  reg [LANES-1:0] lane_valid_reg;
  reg [2*LANES-1:0] lane_offset_reg;
  reg [6*LANES-1:0] lane_phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pos_reg        <= {NCO_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      term_reg       <= TERM_START;
      lane_valid_reg <= {LANES{1'b0}};
    end else begin
      if (gate1_reg) begin
        pos_reg   <= pos_next[NCO_W-1:0];
        count_reg <= count + {{(COUNT_W - 3) {1'b0}}, lanes_used};
        term_reg  <= term + $signed({{(TERM_W - 4) {1'b0}}, lanes_used, 1'b0});
      end
      lane_valid_reg <= below & {LANES{gate1_reg}};
    end
  end

  always @(posedge clk) begin
    lane_offset_reg <= {t3[22:21], t2[22:21], t1[22:21], t0[22:21]};
    lane_phase_reg  <= {t3[20:15], t2[20:15], t1[20:15], t0[20:15]};
  end

  // Keep three beats of samples
  reg [BEAT_W-1:0] beat0_reg;
  reg [BEAT_W-1:0] beat1_reg;
  reg [BEAT_W-1:0] beat2_reg;
  reg [ LANES-1:0] erase0_reg;
  reg [ LANES-1:0] erase1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat0_reg  <= {BEAT_W{1'b0}};
      beat1_reg  <= {BEAT_W{1'b0}};
      beat2_reg  <= {BEAT_W{1'b0}};
      erase0_reg <= {LANES{1'b0}};
      erase1_reg <= {LANES{1'b0}};
    end else begin
      beat0_reg  <= cnd_data;
      beat1_reg  <= beat0_reg;
      beat2_reg  <= beat1_reg;
      erase0_reg <= cnd_erase;
      erase1_reg <= erase0_reg;
    end
  end

  wire [SMP_W*WINDOW-1:0] window = {beat0_reg, beat1_reg, beat2_reg};
  wire [4:0] lane_erase = {erase0_reg[0], erase1_reg};

  // Interpolate each lane
  wire [LANES-1:0] fir_valid;
  wire [BEAT_W-1:0] fir_data;
  wire [LANES-1:0] fir_erase;

  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wp_interp_lane u_lane (
          .clk     (clk),
          .rst_n   (rst_n),
          .s_valid (lane_valid_reg[g]),
          .s_offset(lane_offset_reg[2*g+:2]),
          .s_phase (lane_phase_reg[6*g+:6]),
          .s_window(window),
          .s_erase (lane_erase),
          .m_valid (fir_valid[g]),
          .m_data  (fir_data[SMP_W*g+:SMP_W]),
          .m_erase (fir_erase[g])
      );
    end
  endgenerate

  // Delay the gate and the start marker with the lanes
  reg [FIR_DELAY:0] gate_delay_reg;
  reg [FIR_DELAY:0] start_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gate_delay_reg  <= {(FIR_DELAY + 1) {1'b0}};
      start_delay_reg <= {(FIR_DELAY + 1) {1'b0}};
    end else begin
      gate_delay_reg  <= {gate_delay_reg[FIR_DELAY-1:0], gate1_reg};
      start_delay_reg <= {start_delay_reg[FIR_DELAY-1:0], start1_reg};
    end
  end

  // Pack the samples into beats
  wp_interp_pack u_pack (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fir_valid),
      .s_data (fir_data),
      .s_erase(fir_erase),
      .s_start(start_delay_reg[FIR_DELAY]),
      .s_gate (gate_delay_reg[FIR_DELAY]),
      .m_valid(ip_valid),
      .m_data (ip_data),
      .m_erase(ip_erase),
      .m_gate (ip_gate)
  );

  // Measure the preamble phase
  wp_interp_zps u_zps (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .step      (step_reg),
      .target    (target_reg),
      .bit_term  (term_reg),
      .ip_valid  (ip_valid),
      .ip_data   (ip_data),
      .ip_erase  (ip_erase),
      .ip_gate   (ip_gate),
      .freq_on   (freq_on),
      .freq      (zps_freq),
      .jump_valid(jump_valid),
      .jump      (jump),
      .done      (ip_zps_valid)
  );

  assign ip_zps_bit  = count_reg;
  assign ip_zps_freq = zps_freq;

endmodule
